// Grants of the four banks onto tx_rsp and tx_dat of one host port, and their GoAcks.
// One grant per cycle is sent, round-robin over the banks whose head has the
// credits it needs. Every GO_S/GO_E takes a tracker entry that waits for the
// GoAck, so a GoAck that matches no entry is reported as unexpected. A matched
// GoAck keeps its entry until the top has handed it to the bank.
module akm_host_grant_out
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic            [NUM_BANKS-1:0] grant_valid,
    input  akm_host_grant_t [NUM_BANKS-1:0] grant,
    output logic            [NUM_BANKS-1:0] grant_pop,
    output logic                            answer_sent,

    input  logic                   rsp_credit_in,
    input  logic                   dat_credit_in,
    output logic                   tx_rsp_valid,
    output logic [            1:0] tx_rsp_opcode,
    output logic [LINE_ADDR_W-1:0] tx_rsp_line,
    output logic                   tx_dat_valid,
    output logic [LINE_ADDR_W-1:0] tx_dat_line,
    output logic [     DATA_W-1:0] tx_dat_data,
    output logic                   credit_fault,

    input  logic                   goack_valid,
    input  logic [LINE_ADDR_W-1:0] goack_line,
    output logic                   goack_fault,

    output logic                   ack_valid,
    output logic [LINE_ADDR_W-1:0] ack_line,
    input  logic                   ack_taken
);

  localparam int unsigned GO_SLOTS = 16;
  localparam int unsigned GO_INDEX_W = $clog2(GO_SLOTS);
  localparam logic [HOST_CREDIT_W-1:0] CREDIT_MAX = '1;

  typedef logic [GO_INDEX_W-1:0] go_index_t;

  logic [HOST_CREDIT_W-1:0] rsp_credits;
  logic [HOST_CREDIT_W-1:0] dat_credits;

  logic [NUM_BANKS-1:0] head_is_go;
  logic [NUM_BANKS-1:0] send_ready;
  logic [BANK_W-1:0] send_bank;
  logic send;
  logic send_go;
  akm_host_grant_t send_grant;

  // GO tracker
  logic [GO_SLOTS-1:0] go_valid;
  logic [GO_SLOTS-1:0] go_acked;
  logic [LINE_ADDR_W-1:0] go_line[GO_SLOTS];
  logic go_free_found;
  go_index_t go_free;
  logic [GO_SLOTS-1:0] go_match;
  logic goack_hit;
  go_index_t goack_slot;
  go_index_t ack_slot;
  logic ack_push_ready;
  logic [GO_INDEX_W:0] ack_count;

  // Send choice
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_ready
    assign head_is_go[b] = (grant[b].opcode == DRSP_GO_S) || (grant[b].opcode == DRSP_GO_E);
    assign send_ready[b] = grant_valid[b] && (rsp_credits != '0)
        && (!head_is_go[b] || ((dat_credits != '0) && go_free_found));
  end

  akm_rr_arb #(
      .N(NUM_BANKS)
  ) u_send_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(send_ready),
      .advance(1'b1),
      .grant(grant_pop),
      .grant_idx(send_bank),
      .grant_valid(send)
  );

  assign send_grant = grant[send_bank];
  assign send_go = send && head_is_go[send_bank];
  assign answer_sent = send;

  // Link outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_rsp_valid  <= 1'b0;
      tx_rsp_opcode <= '0;
      tx_rsp_line   <= '0;
      tx_dat_valid  <= 1'b0;
      tx_dat_line   <= '0;
    end else begin
      tx_rsp_valid <= send;
      tx_dat_valid <= send_go;
      if (send) begin
        tx_rsp_opcode <= send_grant.opcode;
        tx_rsp_line   <= send_grant.line;
      end
      if (send_go) begin
        tx_dat_line <= send_grant.line;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_go) begin
      tx_dat_data <= send_grant.data;
    end
  end

  // Credits from the host. A pulse that would pass the counter range is
  // dropped and reported.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_credits <= '0;
      dat_credits <= '0;
    end else begin
      if (rsp_credit_in && !(rsp_credits == CREDIT_MAX && !send)) begin
        rsp_credits <= rsp_credits + 1'b1 - HOST_CREDIT_W'(send);
      end else begin
        rsp_credits <= rsp_credits - HOST_CREDIT_W'(send);
      end
      if (dat_credit_in && !(dat_credits == CREDIT_MAX && !send_go)) begin
        dat_credits <= dat_credits + 1'b1 - HOST_CREDIT_W'(send_go);
      end else begin
        dat_credits <= dat_credits - HOST_CREDIT_W'(send_go);
      end
    end
  end

  assign credit_fault = (rsp_credit_in && rsp_credits == CREDIT_MAX && !send)
      || (dat_credit_in && dat_credits == CREDIT_MAX && !send_go);

  // Lowest free tracker entry
  always_comb begin
    go_free_found = 1'b0;
    go_free = '0;
    for (int i = GO_SLOTS - 1; i >= 0; i--) begin
      if (!go_valid[i]) begin
        go_free_found = 1'b1;
        go_free = go_index_t'(i);
      end
    end
  end

  // GoAck lookup
  always_comb begin
    goack_slot = '0;
    for (int i = 0; i < GO_SLOTS; i++) begin
      go_match[i] = go_valid[i] && !go_acked[i] && (go_line[i] == goack_line);
      if (go_match[i]) begin
        goack_slot = go_index_t'(i);
      end
    end
  end

  assign goack_hit   = goack_valid && (go_match != '0);
  assign goack_fault = goack_valid && !goack_hit;

  // GoAcks wait here in arrival order until the bank takes them
  akm_fifo #(
      .WIDTH(GO_INDEX_W),
      .DEPTH(GO_SLOTS)
  ) u_ack_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(goack_hit),
      .push_ready(ack_push_ready),
      .push_data(goack_slot),
      .pop_valid(ack_valid),
      .pop_ready(ack_taken),
      .pop_data(ack_slot),
      .count(ack_count)
  );

  assign ack_line = go_line[ack_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      go_valid <= '0;
      go_acked <= '0;
    end else begin
      if (ack_taken) begin
        go_valid[ack_slot] <= 1'b0;
        go_acked[ack_slot] <= 1'b0;
      end
      if (goack_hit) begin
        go_acked[goack_slot] <= 1'b1;
      end
      if (send_go) begin
        go_valid[go_free] <= 1'b1;
        go_acked[go_free] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_go) begin
      go_line[go_free] <= send_grant.line;
    end
  end

endmodule
