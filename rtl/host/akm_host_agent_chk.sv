// Checker bound to akm_host_agent: link rules at the ports and the bank channels.
module akm_host_agent_chk
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic traffic_enable,
    input logic running,

    input logic [NUM_HOST_PORTS-1:0]                  hl_rx_req_valid,
    input logic [NUM_HOST_PORTS-1:0]                  hl_rx_req_credit,
    input logic [NUM_HOST_PORTS-1:0]                  hl_rx_dat_valid,
    input logic [NUM_HOST_PORTS-1:0]                  hl_rx_dat_kind,
    input logic [NUM_HOST_PORTS-1:0]                  hl_rx_dat_credit,
    input logic [NUM_HOST_PORTS-1:0]                  hl_tx_rsp_valid,
    input logic [NUM_HOST_PORTS-1:0][            1:0] hl_tx_rsp_opcode,
    input logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_rsp_line,
    input logic [NUM_HOST_PORTS-1:0]                  hl_tx_rsp_credit,
    input logic [NUM_HOST_PORTS-1:0]                  hl_tx_dat_valid,
    input logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_dat_line,
    input logic [NUM_HOST_PORTS-1:0]                  hl_tx_dat_credit,
    input logic [NUM_HOST_PORTS-1:0]                  hl_tx_snp_valid,
    input logic [NUM_HOST_PORTS-1:0]                  hl_tx_snp_credit,

    input logic            [NUM_BANKS-1:0]      bank_req_valid,
    input logic            [NUM_BANKS-1:0]      bank_req_ready,
    input akm_line_req_t   [NUM_BANKS-1:0]      bank_req_payload,
    input logic            [NUM_BANKS-1:0]      grant_valid,
    input logic            [NUM_BANKS-1:0]      grant_ready,
    input akm_host_grant_t [NUM_BANKS-1:0]      grant,
    input logic            [NUM_BANKS-1:0]      snoop_in_valid,
    input logic            [NUM_BANKS-1:0]      snoop_in_ready,
    input akm_d2h_snp_t    [NUM_BANKS-1:0]      snoop_in,
    input logic            [NUM_BANKS-1:0][1:0] snoop_count,
    input logic            [NUM_BANKS-1:0]      goack_valid,
    input logic            [NUM_BANKS-1:0]      snoop_done_valid,

    input logic [NUM_HOST_PORTS-1:0] req_fault,
    input logic [NUM_HOST_PORTS-1:0] wdat_fault,

    input logic       fault_valid,
    input akm_fault_t fault_report
);

  localparam logic [HOST_CREDIT_W-1:0] CREDIT_MAX = '1;

  // The bank outputs are registered, so they must be quiet from the cycle
  // after the first reset edge. The link is gated with rst_n itself.
  logic reset_seen;
  logic in_reset;

  initial begin
    reset_seen = 1'b0;
  end

  always @(posedge clk) begin
    in_reset <= !rst_n;
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  link_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      hl_rx_req_credit == '0 && hl_rx_dat_credit == '0 && hl_tx_rsp_valid == '0
      && hl_tx_dat_valid == '0 && hl_tx_snp_valid == '0)
  else $error("%m: link valid or credit high in reset");

  quiet_in_reset :
  assert property (@(posedge clk) reset_seen && in_reset |->
      bank_req_valid == '0 && grant_ready == '0 && snoop_in_ready == '0 && goack_valid == '0
      && snoop_done_valid == '0 && !fault_valid)
  else $error("%m: bank output active in reset");

  // Grants are never refused
  grant_always_taken :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid != '0 |-> (grant_valid & ~grant_ready) == '0)
  else $error("%m: grant offered while grant_ready is low");

  fault_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid |-> fault_report.kind == FLT_HOST_UNEXPECTED && fault_report.source == FSRC_HOST
      && !$isunknown(
      fault_report
  ))
  else $error("%m: fault report with kind %0d source %0d", fault_report.kind, fault_report.source);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    akm_handshake_chk #(
        .WIDTH($bits(akm_line_req_t))
    ) u_bank_req_chk (
        .clk(clk),
        .rst_n(rst_n),
        .valid(bank_req_valid[b]),
        .ready(bank_req_ready[b]),
        .payload(bank_req_payload[b])
    );

    akm_handshake_chk #(
        .WIDTH($bits(akm_host_grant_t))
    ) u_grant_chk (
        .clk(clk),
        .rst_n(rst_n),
        .valid(grant_valid[b]),
        .ready(grant_ready[b]),
        .payload(grant[b])
    );

    akm_handshake_chk #(
        .WIDTH($bits(akm_d2h_snp_t))
    ) u_snoop_chk (
        .clk(clk),
        .rst_n(rst_n),
        .valid(snoop_in_valid[b]),
        .ready(snoop_in_ready[b]),
        .payload(snoop_in[b])
    );

    snoop_ready_follows_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        snoop_in_ready[b] == (running && snoop_count[b] != 2'd2))
    else $error("%m: snoop_ready %0d with %0d queued", snoop_in_ready[b], snoop_count[b]);

    request_routed :
    assert property (@(posedge clk) disable iff (!rst_n) bank_req_valid[b] |-> bank_of(
        bank_req_payload[b].line
    ) == BANK_W'(b) && bank_req_payload[b].src == SRC_HOST)
    else $error("%m: request for line %h on bank channel %0d", bank_req_payload[b].line, b);
  end

  for (genvar p = 0; p < NUM_HOST_PORTS; p++) begin : g_port
    // Credits the host holds, counted at the link
    int unsigned req_held;
    int unsigned wdat_held;
    int unsigned rsp_held;
    int unsigned dat_held;
    int unsigned snp_held;
    logic write_beat;

    assign write_beat = hl_rx_dat_valid[p] && (hl_rx_dat_kind[p] == HDAT_WRITE);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        req_held  <= 0;
        wdat_held <= 0;
        rsp_held  <= 0;
        dat_held  <= 0;
        snp_held  <= 0;
      end else begin
        req_held <= req_held + 32'(hl_rx_req_credit[p]) - 32'(hl_rx_req_valid[p] && req_held != 0);
        wdat_held <= wdat_held + 32'(hl_rx_dat_credit[p]) - 32'(write_beat && wdat_held != 0);
        rsp_held <= rsp_held + 32'(hl_tx_rsp_credit[p] && rsp_held < 32'(CREDIT_MAX))
            - 32'(hl_tx_rsp_valid[p]);
        dat_held <= dat_held + 32'(hl_tx_dat_credit[p] && dat_held < 32'(CREDIT_MAX))
            - 32'(hl_tx_dat_valid[p]);
        snp_held <= snp_held + 32'(hl_tx_snp_credit[p] && snp_held < 32'(CREDIT_MAX))
            - 32'(hl_tx_snp_valid[p]);
      end
    end

    req_credits_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) req_held <= HOST_REQ_CREDITS)
    else $error("%m: host holds %0d request credits", req_held);

    wdat_credits_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) wdat_held <= HOST_WDATA_CREDITS)
    else $error("%m: host holds %0d write-data credits", wdat_held);

    req_credit_needs_enable :
    assert property (@(posedge clk) disable iff (!rst_n) hl_rx_req_credit[p] |-> $past(
        traffic_enable
    ))
    else $error("%m: request credit before traffic_enable");

    wdat_credit_needs_enable :
    assert property (@(posedge clk) disable iff (!rst_n) hl_rx_dat_credit[p] |-> $past(
        traffic_enable
    ))
    else $error("%m: write-data credit before traffic_enable");

    // A message sent without a credit is reported once it reaches its stage
    req_without_credit_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
        hl_rx_req_valid[p] && req_held == 0 |=> req_fault[p])
    else $error("%m: request without credit not reported");

    wdat_without_credit_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_beat && wdat_held == 0 |=> ##1 wdat_fault[p])
    else $error("%m: write data without credit not reported");

    // The block never sends without a credit
    tx_rsp_has_credit :
    assert property (@(posedge clk) disable iff (!rst_n) hl_tx_rsp_valid[p] |-> rsp_held != 0)
    else $error("%m: tx_rsp without credit");

    tx_dat_has_credit :
    assert property (@(posedge clk) disable iff (!rst_n) hl_tx_dat_valid[p] |-> dat_held != 0)
    else $error("%m: tx_dat without credit");

    tx_snp_has_credit :
    assert property (@(posedge clk) disable iff (!rst_n) hl_tx_snp_valid[p] |-> snp_held != 0)
    else $error("%m: tx_snp without credit");

    // GO_S and GO_E leave with their data, Cmp and GO_ERR without
    go_with_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        hl_tx_dat_valid[p] == (hl_tx_rsp_valid[p]
            && (hl_tx_rsp_opcode[p] == DRSP_GO_S || hl_tx_rsp_opcode[p] == DRSP_GO_E)))
    else $error("%m: GO and its data not in the same cycle");

    go_data_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        hl_tx_dat_valid[p] |-> hl_tx_dat_line[p] == hl_tx_rsp_line[p])
    else $error("%m: GO data for another line");
  end

  running_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> running)
  else $error("%m: not running one cycle after reset");

endmodule

bind akm_host_agent akm_host_agent_chk u_akm_host_agent_chk (
    .clk(clk),
    .rst_n(rst_n),
    .traffic_enable(traffic_enable),
    .running(running),
    .hl_rx_req_valid(hl_rx_req_valid),
    .hl_rx_req_credit(hl_rx_req_credit),
    .hl_rx_dat_valid(hl_rx_dat_valid),
    .hl_rx_dat_kind(hl_rx_dat_kind),
    .hl_rx_dat_credit(hl_rx_dat_credit),
    .hl_tx_rsp_valid(hl_tx_rsp_valid),
    .hl_tx_rsp_opcode(hl_tx_rsp_opcode),
    .hl_tx_rsp_line(hl_tx_rsp_line),
    .hl_tx_rsp_credit(hl_tx_rsp_credit),
    .hl_tx_dat_valid(hl_tx_dat_valid),
    .hl_tx_dat_line(hl_tx_dat_line),
    .hl_tx_dat_credit(hl_tx_dat_credit),
    .hl_tx_snp_valid(hl_tx_snp_valid),
    .hl_tx_snp_credit(hl_tx_snp_credit),
    .bank_req_valid(bank_req_valid),
    .bank_req_ready(bank_req_ready),
    .bank_req_payload(bank_req_payload),
    .grant_valid(grant_valid),
    .grant_ready(grant_ready),
    .grant(grant),
    .snoop_in_valid(snoop_in_valid),
    .snoop_in_ready(snoop_in_ready),
    .snoop_in(snoop_in),
    .snoop_count(snoop_count),
    .goack_valid(goack_valid),
    .snoop_done_valid(snoop_done_valid),
    .req_fault(req_fault),
    .wdat_fault(wdat_fault),
    .fault_valid(fault_valid),
    .fault_report(fault_report)
);
