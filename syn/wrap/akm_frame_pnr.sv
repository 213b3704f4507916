// Layout top of the frame allocator with flat ports

module akm_frame_pnr
  import akm_pkg::*;
  import akm_pnr_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  akm_cfg_t                                cfg,
    input  akm_accessed_forward_t   [NUM_BANKS-1:0] accessed_forward,
    output logic                    [NUM_BANKS-1:0] accessed_ready,
    input  akm_frame_forward_t                      mig_forward,
    output akm_frame_backward_t                     mig_backward,
    output akm_mem_forward_t                        mem_forward,
    input  akm_mem_backward_t                       mem_backward,
    output akm_frame_stat_forward_t                 stat_forward,
    output akm_fault_forward_t                      fault_forward,
    input  logic                                    table_write_pending,
    output logic                                    rebuild_reads_out
);

  akm_cfg_if cfg_if ();
  akm_accessed_if accessed_if[NUM_BANKS] ();
  akm_frame_if mig_if ();
  akm_mem_if mem_if ();
  akm_tier_stat_if stat_if ();
  akm_fault_if fault_if ();
  akm_remap_order_if order_if ();

  assign order_if.write_pending = table_write_pending;
  assign rebuild_reads_out = order_if.reads_out;

  assign cfg_if.cfg = cfg;

  // Lanes
  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_lane
    assign accessed_if[lane].valid = accessed_forward[lane].valid;
    assign accessed_if[lane].frame = accessed_forward[lane].frame;
    assign accessed_ready[lane] = accessed_if[lane].ready;
  end

  // Migration engine
  assign mig_if.take_valid = mig_forward.take_valid;
  assign mig_if.take_tenant = mig_forward.take_tenant;
  assign mig_if.take_page = mig_forward.take_page;
  assign mig_if.free_valid = mig_forward.free_valid;
  assign mig_if.free_frame = mig_forward.free_frame;
  assign mig_if.free_tenant = mig_forward.free_tenant;
  assign mig_if.demote_ready = mig_forward.demote_ready;
  assign mig_if.quota_wait = mig_forward.quota_wait;
  assign mig_if.tokens_ok = mig_forward.tokens_ok;
  assign mig_backward.avail = mig_if.avail;
  assign mig_backward.take_done = mig_if.take_done;
  assign mig_backward.take_err = mig_if.take_err;
  assign mig_backward.take_frame = mig_if.take_frame;
  assign mig_backward.free_ready = mig_if.free_ready;
  assign mig_backward.demote_valid = mig_if.demote_valid;
  assign mig_backward.demote_frame = mig_if.demote_frame;
  assign mig_backward.demote_page = mig_if.demote_page;
  assign mig_backward.demote_tenant = mig_if.demote_tenant;
  assign mig_backward.quota_drop = mig_if.quota_drop;

  // Memory, statistics and faults
  assign mem_forward.req_valid = mem_if.req_valid;
  assign mem_forward.req = mem_if.req;
  assign mem_if.req_ready = mem_backward.req_ready;
  assign mem_if.rsp_valid = mem_backward.rsp_valid;
  assign mem_if.rsp = mem_backward.rsp;
  assign stat_forward.free_frames = stat_if.free_frames;
  assign stat_forward.rebuild_done = stat_if.rebuild_done;
  assign fault_forward.valid = fault_if.valid;
  assign fault_forward.fault = fault_if.fault;

  akm_frame u_frame (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg_if),
      .accessed   (accessed_if),
      .mig        (mig_if),
      .remap_order(order_if),
      .mem        (mem_if),
      .stat       (stat_if),
      .fault      (fault_if)
  );

endmodule
