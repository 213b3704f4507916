// Layout top of the remap cache and walker with flat ports

module akm_remap_pnr
  import akm_pkg::*;
  import akm_pnr_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  akm_cfg_t                                cfg,
    input  akm_remap_forward_t      [NUM_BANKS-1:0] lane_forward,
    output akm_remap_backward_t     [NUM_BANKS-1:0] lane_backward,
    input  akm_shootdown_forward_t                  mig_forward,
    output akm_shootdown_backward_t                 mig_backward,
    output akm_mem_forward_t                        mem_forward,
    input  akm_mem_backward_t                       mem_backward,
    output akm_fault_forward_t                      fault_forward,
    output logic                                    table_write_pending,
    input  logic                                    rebuild_reads_out
);

  akm_cfg_if cfg_if ();
  akm_remap_if lane_if[NUM_BANKS] ();
  akm_shootdown_if mig_if ();
  akm_mem_if mem_if ();
  akm_fault_if fault_if ();
  akm_remap_order_if order_if ();

  assign table_write_pending = order_if.write_pending;
  assign order_if.reads_out = rebuild_reads_out;

  assign cfg_if.cfg = cfg;

  // Lanes
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_lane
    assign lane_if[bank].req_valid = lane_forward[bank].req_valid;
    assign lane_if[bank].req = lane_forward[bank].req;
    assign lane_backward[bank].req_ready = lane_if[bank].req_ready;
    assign lane_backward[bank].rsp_valid = lane_if[bank].rsp_valid;
    assign lane_backward[bank].rsp = lane_if[bank].rsp;
    assign lane_backward[bank].shoot_valid = lane_if[bank].shoot_valid;
    assign lane_backward[bank].shoot_page = lane_if[bank].shoot_page;
  end

  // Migration engine
  assign mig_if.write_valid = mig_forward.write_valid;
  assign mig_if.write_page = mig_forward.write_page;
  assign mig_if.write_entry = mig_forward.write_entry;
  assign mig_if.shoot_valid = mig_forward.shoot_valid;
  assign mig_if.shoot_page = mig_forward.shoot_page;
  assign mig_backward.write_ready = mig_if.write_ready;
  assign mig_backward.write_done = mig_if.write_done;
  assign mig_backward.write_err = mig_if.write_err;
  assign mig_backward.shoot_ready = mig_if.shoot_ready;

  // Memory and faults
  assign mem_forward.req_valid = mem_if.req_valid;
  assign mem_forward.req = mem_if.req;
  assign mem_if.req_ready = mem_backward.req_ready;
  assign mem_if.rsp_valid = mem_backward.rsp_valid;
  assign mem_if.rsp = mem_backward.rsp;
  assign fault_forward.valid = fault_if.valid;
  assign fault_forward.fault = fault_if.fault;

  akm_remap u_remap (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_if),
      .lane (lane_if),
      .mig  (mig_if),
      .order(order_if),
      .mem  (mem_if),
      .fault(fault_if)
  );

endmodule
