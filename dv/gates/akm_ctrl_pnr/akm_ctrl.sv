// Control ports around the synthesized netlist of its layout wrapper
module akm_ctrl
  import akm_pkg::*;
  import akm_pnr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq,

    output logic [NUM_HOST_PORTS-1:0] hl_link_up,
    input  logic [NUM_HOST_PORTS-1:0] hl_host_ready,

    akm_cfg_if.ctrl cfg,
    akm_bank_stat_if.ctrl stat[NUM_BANKS],
    akm_tier_stat_if.ctrl tier,
    akm_line_req_if.src probe[NUM_BANKS],
    akm_fault_if.ctrl fault[NUM_FAULT_SOURCES],
    akm_flip_ctrl_if.ctrl flip
);

  akm_bank_stat_forward_t [NUM_BANKS-1:0] stat_forward;
  akm_hot_stat_forward_t hot_stat_forward;
  akm_mig_stat_forward_t mig_stat_forward;
  akm_frame_stat_forward_t frame_stat_forward;
  akm_line_req_forward_t [NUM_BANKS-1:0] probe_forward;
  logic [NUM_BANKS-1:0] probe_ready;
  akm_fault_forward_t [NUM_FAULT_SOURCES-1:0] fault_forward;

  // Banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign stat_forward[bank].hit = stat[bank].hit;
    assign stat_forward[bank].miss = stat[bank].miss;
    assign stat_forward[bank].tenant = stat[bank].tenant;
    assign stat_forward[bank].probe_done = stat[bank].probe_done;
    assign stat_forward[bank].init_done = stat[bank].init_done;

    assign probe[bank].valid = probe_forward[bank].valid;
    assign probe[bank].req = probe_forward[bank].req;
    assign probe_ready[bank] = probe[bank].ready;
  end

  // Tiering units
  assign hot_stat_forward.untracked = tier.untracked;
  assign hot_stat_forward.hot_dropped = tier.hot_dropped;
  assign hot_stat_forward.hot_ready = tier.hot_ready;
  assign mig_stat_forward.promoted = tier.promoted;
  assign mig_stat_forward.promoted_tenant = tier.promoted_tenant;
  assign mig_stat_forward.demoted = tier.demoted;
  assign mig_stat_forward.demoted_tenant = tier.demoted_tenant;
  assign mig_stat_forward.mig_dropped = tier.mig_dropped;
  assign frame_stat_forward.free_frames = tier.free_frames;
  assign frame_stat_forward.rebuild_done = tier.rebuild_done;

  // Fault sources
  for (genvar source = 0; source < NUM_FAULT_SOURCES; source++) begin : g_fault
    assign fault_forward[source].valid = fault[source].valid;
    assign fault_forward[source].fault = fault[source].fault;
  end

  akm_ctrl_pnr u_gate (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .hl_link_up        (hl_link_up),
      .hl_host_ready     (hl_host_ready),
      .cfg               (cfg.cfg),
      .stat_forward      (stat_forward),
      .hot_stat_forward  (hot_stat_forward),
      .mig_stat_forward  (mig_stat_forward),
      .frame_stat_forward(frame_stat_forward),
      .probe_forward     (probe_forward),
      .probe_ready       (probe_ready),
      .fault_forward     (fault_forward),
      .flip_cmd_valid    (flip.cmd_valid),
      .flip_cmd_ready    (flip.cmd_ready),
      .flip_cmd_page     (flip.cmd_page),
      .flip_cmd_to_device(flip.cmd_to_device),
      .flip_cmd_tenant   (flip.cmd_tenant),
      .flip_cmd_done     (flip.cmd_done),
      .flip_cmd_err      (flip.cmd_err),
      .drain_valid       (flip.drain_valid),
      .drain_ready       (flip.drain_ready),
      .drain_page        (flip.drain_page),
      .drain_to_device   (flip.drain_to_device),
      .drain_done        (flip.drain_done)
  );

endmodule
