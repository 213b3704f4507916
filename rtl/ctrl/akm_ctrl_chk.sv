// Checker bound to akm_ctrl: APB, start-up gating, flip commands and probe
// channels.
module akm_ctrl_chk
  import akm_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              apb_psel,
    input logic                                              apb_penable,
    input logic                                              apb_pready,
    input logic                                              apb_pslverr,
    input logic                                              irq,
    input logic          [NUM_HOST_PORTS-1:0]                hl_link_up,
    input logic                                              init_done_q,
    input logic          [NUM_HOST_PORTS-1:0]                host_ready_seen,
    input logic                                              traffic_enable_q,
    input logic          [     NUM_BANKS-1:0]                bank_init_done,
    input logic          [     NUM_BANKS-1:0]                probe_valid,
    input logic          [     NUM_BANKS-1:0]                probe_ready,
    input akm_line_req_t                                     probe_req         [NUM_BANKS],
    input logic          [   NUM_TENANTS-1:0][BANK_WAYS-1:0] cfg_way_mask,
    input logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] cfg_mshr_max,
    input logic                                              flip_cmd_valid,
    input logic                                              flip_cmd_ready,
    input logic          [        PAGE_W-1:0]                flip_cmd_page,
    input logic                                              flip_cmd_to_device,
    input logic          [      TENANT_W-1:0]                flip_cmd_tenant,
    input logic                                              flip_cmd_done,
    input logic                                              flip_busy
);

  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready)
  else $error("%m: PREADY high in reset");

  slverr_only_at_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr |-> apb_psel && apb_penable && apb_pready)
  else $error("%m: PSLVERR outside a transfer");

  irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("%m: irq is X");

  // Start-up gating
  logic out_of_reset_q;
  logic banks_done_q;
  logic init_done_prev_q;
  logic [NUM_HOST_PORTS-1:0] seen_prev_q;

  always_ff @(posedge clk) begin
    out_of_reset_q <= rst_n;
    banks_done_q <= &bank_init_done;
    init_done_prev_q <= init_done_q;
    seen_prev_q <= host_ready_seen;
  end

  link_up_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) hl_link_up == {NUM_HOST_PORTS{init_done_q}})
  else $error("%m: link up disagrees with init done");

  init_done_follows_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q |-> init_done_q == banks_done_q)
  else $error("%m: init done does not follow the banks");

  traffic_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      traffic_enable_q |-> init_done_prev_q && (&seen_prev_q))
  else $error("%m: traffic enabled before init done and both host ports ready");

  host_ready_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q |-> (seen_prev_q & ~host_ready_seen) == '0)
  else $error("%m: a host ready seen bit cleared");

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    way_mask_never_empty :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_way_mask[t] != '0)
    else $error("%m: tenant %0d has no way", t);

    mshr_limit_never_zero :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_mshr_max[t] != '0)
    else $error("%m: tenant %0d has an MSHR limit of 0", t);
  end

  // Software flips: one command at a time, and BUSY covers it from START to
  // its done
  akm_handshake_chk #(
      .WIDTH(PAGE_W + 1 + TENANT_W)
  ) u_flip_cmd_handshake_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(flip_cmd_valid),
      .ready(flip_cmd_ready),
      .payload({flip_cmd_page, flip_cmd_to_device, flip_cmd_tenant})
  );

  flip_command_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) flip_cmd_valid |-> flip_busy)
  else $error("%m: flip command without FLIP_STATUS.BUSY");

  flip_done_after_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      flip_cmd_done |-> flip_busy && (!flip_cmd_valid || flip_cmd_ready))
  else $error("%m: flip done without a flip taken");

  // Probe channels
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    no_probe_in_reset :
    assert property (@(posedge clk) !rst_n |-> !(probe_valid[b] && rst_n))
    else $error("%m: probe valid in reset");

    akm_handshake_chk #(
        .WIDTH($bits(akm_line_req_t))
    ) u_probe_handshake_chk (
        .clk(clk),
        .rst_n(rst_n),
        .valid(probe_valid[b]),
        .ready(probe_ready[b]),
        .payload(probe_req[b])
    );
  end

endmodule

bind akm_ctrl akm_ctrl_chk u_akm_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq(irq),
    .hl_link_up(hl_link_up),
    .init_done_q(init_done_q),
    .host_ready_seen(host_ready_seen),
    .traffic_enable_q(traffic_enable_q),
    .bank_init_done(bank_init_done),
    .probe_valid(probe_valid),
    .probe_ready(probe_ready),
    .probe_req(probe_req),
    .cfg_way_mask(cfg.cfg.way_mask),
    .cfg_mshr_max(cfg.cfg.mshr_max),
    .flip_cmd_valid(flip.cmd_valid),
    .flip_cmd_ready(flip.cmd_ready),
    .flip_cmd_page(flip.cmd_page),
    .flip_cmd_to_device(flip.cmd_to_device),
    .flip_cmd_tenant(flip.cmd_tenant),
    .flip_cmd_done(flip.cmd_done),
    .flip_busy(flip_busy)
);
