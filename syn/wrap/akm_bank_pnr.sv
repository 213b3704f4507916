// Layout top of bank 0 with flat ports

module akm_bank_pnr
  import akm_pkg::*;
  import akm_pnr_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  akm_cfg_t                                  cfg,
    input  akm_line_req_forward_t                     req_forward,
    output logic                                      req_ready,
    output logic                    [NUM_TENANTS-1:0] tenant_hold,
    output logic                                      probe_only,
    output akm_dev_rsp_forward_t                      dev_rsp_forward,
    output akm_host_bank_forward_t                    host_forward,
    input  akm_host_bank_backward_t                   host_backward,
    output akm_lane_forward_t                         lane_forward,
    input  akm_lane_backward_t                        lane_backward,
    input  logic                                      wbb_query_valid,
    input  logic                    [LINE_ADDR_W-1:0] wbb_query_line,
    output logic                                      wbb_busy,
    output akm_bank_stat_forward_t                    stat_forward,
    input  logic                                      fence_valid,
    input  logic                    [     PAGE_W-1:0] fence_page,
    input  logic                                      flip_wake,
    input  logic                                      flip_wake_failed,
    input  logic                                      flip_wake_to_device,
    input  logic                                      flip_req_refused,
    output logic                                      flip_req_valid,
    input  logic                                      flip_req_ready,
    output logic                    [     PAGE_W-1:0] flip_req_page,
    output logic                    [   TENANT_W-1:0] flip_req_tenant,
    output akm_fault_forward_t                        fault_forward
);

  akm_cfg_if cfg_if ();
  akm_line_req_if req_if ();
  akm_bank_hold_if hold_if ();
  akm_dev_rsp_if dev_rsp_if ();
  akm_host_bank_if host_if ();
  akm_lane_if lane_if ();
  akm_wbb_query_if wbb_if ();
  akm_bank_stat_if stat_if ();
  akm_fault_if fault_if ();
  akm_flip_if flip_if ();

  // Inputs
  assign cfg_if.cfg = cfg;
  assign req_if.valid = req_forward.valid;
  assign req_if.req = req_forward.req;
  assign host_if.grant_ready = host_backward.grant_ready;
  assign host_if.snoop_ready = host_backward.snoop_ready;
  assign host_if.snoop_done_valid = host_backward.snoop_done_valid;
  assign host_if.snoop_done = host_backward.snoop_done;
  assign host_if.goack_valid = host_backward.goack_valid;
  assign host_if.goack_line = host_backward.goack_line;
  assign lane_if.req_ready = lane_backward.req_ready;
  assign lane_if.busy = lane_backward.busy;
  assign lane_if.rsp_valid = lane_backward.rsp_valid;
  assign lane_if.rsp = lane_backward.rsp;
  assign wbb_if.valid = wbb_query_valid;
  assign wbb_if.line = wbb_query_line;

  // Outputs
  assign req_ready = req_if.ready;
  assign tenant_hold = hold_if.hold;
  assign probe_only = hold_if.probe_only;
  assign dev_rsp_forward.rd_valid = dev_rsp_if.rd_valid;
  assign dev_rsp_forward.wr_valid = dev_rsp_if.wr_valid;
  for (genvar port = 0; port < NUM_DEV_PORTS; port++) begin : g_dev_rsp
    assign dev_rsp_forward.rd[port] = dev_rsp_if.rd[port];
    assign dev_rsp_forward.wr[port] = dev_rsp_if.wr[port];
  end
  assign host_forward.grant_valid = host_if.grant_valid;
  assign host_forward.grant = host_if.grant;
  assign host_forward.snoop_valid = host_if.snoop_valid;
  assign host_forward.snoop = host_if.snoop;
  assign lane_forward.req_valid = lane_if.req_valid;
  assign lane_forward.req = lane_if.req;
  assign stat_forward.hit = stat_if.hit;
  assign stat_forward.miss = stat_if.miss;
  assign stat_forward.tenant = stat_if.tenant;
  assign stat_forward.probe_done = stat_if.probe_done;
  assign stat_forward.init_done = stat_if.init_done;
  assign fault_forward.valid = fault_if.valid;
  assign fault_forward.fault = fault_if.fault;
  assign wbb_busy = wbb_if.busy;

  // Migration engine
  assign flip_if.fence_valid = fence_valid;
  assign flip_if.fence_page = fence_page;
  assign flip_if.wake = flip_wake;
  assign flip_if.wake_failed = flip_wake_failed;
  assign flip_if.wake_to_device = flip_wake_to_device;
  assign flip_if.req_refused = flip_req_refused;
  assign flip_if.req_ready = flip_req_ready;
  assign flip_req_valid = flip_if.req_valid;
  assign flip_req_page = flip_if.req_page;
  assign flip_req_tenant = flip_if.req_tenant;

  akm_bank #(
      .BANK_ID(0)
  ) u_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg_if),
      .req    (req_if),
      .hold   (hold_if),
      .dev_rsp(dev_rsp_if),
      .host   (host_if),
      .lane   (lane_if),
      .wbb    (wbb_if),
      .stat   (stat_if),
      .flip   (flip_if),
      .fault  (fault_if)
  );

endmodule
