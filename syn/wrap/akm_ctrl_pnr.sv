// Layout top of control with flat ports

module akm_ctrl_pnr
  import akm_pkg::*;
  import akm_pnr_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            apb_psel,
    input  logic                                            apb_penable,
    input  logic                                            apb_pwrite,
    input  logic                    [       APB_ADDR_W-1:0] apb_paddr,
    input  logic                    [       APB_DATA_W-1:0] apb_pwdata,
    output logic                    [       APB_DATA_W-1:0] apb_prdata,
    output logic                                            apb_pready,
    output logic                                            apb_pslverr,
    output logic                                            irq,
    output logic                    [   NUM_HOST_PORTS-1:0] hl_link_up,
    input  logic                    [   NUM_HOST_PORTS-1:0] hl_host_ready,
    output akm_cfg_t                                        cfg,
    input  akm_bank_stat_forward_t  [        NUM_BANKS-1:0] stat_forward,
    input  akm_hot_stat_forward_t                           hot_stat_forward,
    input  akm_mig_stat_forward_t                           mig_stat_forward,
    input  akm_frame_stat_forward_t                         frame_stat_forward,
    output akm_line_req_forward_t   [        NUM_BANKS-1:0] probe_forward,
    input  logic                    [        NUM_BANKS-1:0] probe_ready,
    input  akm_fault_forward_t      [NUM_FAULT_SOURCES-1:0] fault_forward,
    output logic                                            flip_cmd_valid,
    input  logic                                            flip_cmd_ready,
    output logic                    [           PAGE_W-1:0] flip_cmd_page,
    output logic                                            flip_cmd_to_device,
    output logic                    [         TENANT_W-1:0] flip_cmd_tenant,
    input  logic                                            flip_cmd_done,
    input  logic                                            flip_cmd_err,
    input  logic                                            drain_valid,
    output logic                                            drain_ready,
    input  logic                    [           PAGE_W-1:0] drain_page,
    input  logic                                            drain_to_device,
    output logic                                            drain_done
);

  akm_flip_ctrl_if flip_if ();

  akm_cfg_if cfg_if ();
  akm_bank_stat_if stat_if[NUM_BANKS] ();
  akm_tier_stat_if tier_if ();
  akm_line_req_if probe_if[NUM_BANKS] ();
  akm_fault_if fault_if[NUM_FAULT_SOURCES] ();

  assign cfg = cfg_if.cfg;

  // Banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign stat_if[bank].hit = stat_forward[bank].hit;
    assign stat_if[bank].miss = stat_forward[bank].miss;
    assign stat_if[bank].tenant = stat_forward[bank].tenant;
    assign stat_if[bank].probe_done = stat_forward[bank].probe_done;
    assign stat_if[bank].init_done = stat_forward[bank].init_done;

    assign probe_forward[bank].valid = probe_if[bank].valid;
    assign probe_forward[bank].req = probe_if[bank].req;
    assign probe_if[bank].ready = probe_ready[bank];
  end

  // Tiering units
  assign tier_if.untracked = hot_stat_forward.untracked;
  assign tier_if.hot_dropped = hot_stat_forward.hot_dropped;
  assign tier_if.hot_ready = hot_stat_forward.hot_ready;
  assign tier_if.promoted = mig_stat_forward.promoted;
  assign tier_if.promoted_tenant = mig_stat_forward.promoted_tenant;
  assign tier_if.demoted = mig_stat_forward.demoted;
  assign tier_if.demoted_tenant = mig_stat_forward.demoted_tenant;
  assign tier_if.mig_dropped = mig_stat_forward.mig_dropped;
  assign tier_if.free_frames = frame_stat_forward.free_frames;
  assign tier_if.rebuild_done = frame_stat_forward.rebuild_done;

  // Fault sources
  for (genvar source = 0; source < NUM_FAULT_SOURCES; source++) begin : g_fault
    assign fault_if[source].valid = fault_forward[source].valid;
    assign fault_if[source].fault = fault_forward[source].fault;
  end

  // Migration engine
  assign flip_cmd_valid = flip_if.cmd_valid;
  assign flip_cmd_page = flip_if.cmd_page;
  assign flip_cmd_to_device = flip_if.cmd_to_device;
  assign flip_cmd_tenant = flip_if.cmd_tenant;
  assign flip_if.cmd_ready = flip_cmd_ready;
  assign flip_if.cmd_done = flip_cmd_done;
  assign flip_if.cmd_err = flip_cmd_err;
  assign flip_if.drain_valid = drain_valid;
  assign flip_if.drain_page = drain_page;
  assign flip_if.drain_to_device = drain_to_device;
  assign drain_ready = flip_if.drain_ready;
  assign drain_done = flip_if.drain_done;

  akm_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .irq          (irq),
      .hl_link_up   (hl_link_up),
      .hl_host_ready(hl_host_ready),
      .cfg          (cfg_if),
      .stat         (stat_if),
      .tier         (tier_if),
      .probe        (probe_if),
      .flip         (flip_if),
      .fault        (fault_if)
  );

endmodule
