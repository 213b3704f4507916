// Layout top of lane 0 with flat ports

module akm_lane_pnr
  import akm_pkg::*;
  import akm_pnr_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  akm_cfg_t                 cfg,
    input  akm_lane_forward_t        bank_forward,
    output akm_lane_backward_t       bank_backward,
    output akm_remap_forward_t       remap_forward,
    input  akm_remap_backward_t      remap_backward,
    output akm_mig_lookup_forward_t  mig_forward,
    input  akm_mig_lookup_backward_t mig_backward,
    output akm_hot_report_forward_t  hot_forward,
    output akm_accessed_forward_t    accessed_forward,
    input  logic                     accessed_ready,
    output akm_mem_forward_t         mem_forward,
    input  akm_mem_backward_t        mem_backward,
    output akm_fault_forward_t       fault_forward
);

  akm_cfg_if cfg_if ();
  akm_lane_if bank_if ();
  akm_remap_if remap_if ();
  akm_mig_lookup_if mig_if ();
  akm_hot_report_if hot_if ();
  akm_accessed_if accessed_if ();
  akm_mem_if mem_if ();
  akm_fault_if fault_if ();

  // Inputs
  assign cfg_if.cfg = cfg;
  assign bank_if.req_valid = bank_forward.req_valid;
  assign bank_if.req = bank_forward.req;
  assign remap_if.req_ready = remap_backward.req_ready;
  assign remap_if.rsp_valid = remap_backward.rsp_valid;
  assign remap_if.rsp = remap_backward.rsp;
  assign remap_if.shoot_valid = remap_backward.shoot_valid;
  assign remap_if.shoot_page = remap_backward.shoot_page;
  assign mig_if.hit = mig_backward.hit;
  assign mig_if.slot = mig_backward.slot;
  assign mig_if.read_dest = mig_backward.read_dest;
  assign mig_if.write_both = mig_backward.write_both;
  assign mig_if.write_wait = mig_backward.write_wait;
  assign mig_if.dest = mig_backward.dest;
  assign mig_if.wake = mig_backward.wake;
  assign mig_if.epoch = mig_backward.epoch;
  assign accessed_if.ready = accessed_ready;
  assign mem_if.req_ready = mem_backward.req_ready;
  assign mem_if.rsp_valid = mem_backward.rsp_valid;
  assign mem_if.rsp = mem_backward.rsp;

  // Outputs
  assign bank_backward.req_ready = bank_if.req_ready;
  assign bank_backward.busy = bank_if.busy;
  assign bank_backward.rsp_valid = bank_if.rsp_valid;
  assign bank_backward.rsp = bank_if.rsp;
  assign remap_forward.req_valid = remap_if.req_valid;
  assign remap_forward.req = remap_if.req;
  assign mig_forward.valid = mig_if.valid;
  assign mig_forward.page = mig_if.page;
  assign mig_forward.line_in_page = mig_if.line_in_page;
  assign mig_forward.write = mig_if.write;
  assign mig_forward.wdone_valid = mig_if.wdone_valid;
  assign mig_forward.wdone_slot = mig_if.wdone_slot;
  assign mig_forward.wdone_line_in_page = mig_if.wdone_line_in_page;
  assign mig_forward.epoch_busy = mig_if.epoch_busy;
  assign hot_forward.valid = hot_if.valid;
  assign hot_forward.page = hot_if.page;
  assign hot_forward.tenant = hot_if.tenant;
  assign hot_forward.in_hbm = hot_if.in_hbm;
  assign accessed_forward.valid = accessed_if.valid;
  assign accessed_forward.frame = accessed_if.frame;
  assign mem_forward.req_valid = mem_if.req_valid;
  assign mem_forward.req = mem_if.req;
  assign fault_forward.valid = fault_if.valid;
  assign fault_forward.fault = fault_if.fault;

  akm_lane #(
      .BANK_ID(0)
  ) u_lane (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_if),
      .bank    (bank_if),
      .remap   (remap_if),
      .mig     (mig_if),
      .hot     (hot_if),
      .accessed(accessed_if),
      .mem     (mem_if),
      .fault   (fault_if)
  );

endmodule
