// Write-back scrub rules, bound into every akm_bank_pipe
module akm_bank_scrub_chk
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   s3_valid,
    input akm_pipe_kind_e         s3_kind,
    input logic                   s3_fill,
    input akm_op_e                s3_op,
    input logic [LINE_ADDR_W-1:0] s3_line,
    input logic                   s3_done,
    input logic                   s3_wbb_hit,
    input logic [      WBB_W-1:0] s3_wbb_idx,
    input logic                   s3_trk_free,
    input logic                   s3_claim_new,
    input logic [LINE_ADDR_W-1:0] s3_claim_line,
    input logic                   s3_pin_valid,
    input logic [      WBB_W-1:0] s3_pin_idx,
    input logic                   wbb_free_shared,
    input logic [WBB_ENTRIES-1:0] wbb_valid,
    input logic [WBB_ENTRIES-1:0] wbb_acked,
    input logic [WBB_ENTRIES-1:0] wbb_fault_wait,
    input logic                   buffer_starved,
    input logic                   s3_fault_valid,
    input akm_fault_e             s3_fault_kind,

    input logic           [TRACKERS-1:0] trk_valid,
    input akm_trk_entry_t                trk_entry[TRACKERS],

    input logic scrub_end_valid
);

  logic line_scrubbed;

  always_comb begin
    line_scrubbed = 1'b0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (trk_valid[i] && trk_entry[i].kind == TRK_SCRUB && trk_entry[i].line == s3_line) begin
        line_scrubbed = 1'b1;
      end
    end
  end

  // A way probe acts on its way without a tracker compare, so it is left out
  no_request_past_scrub :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_kind == PIPE_REQUEST && !is_way_probe_op(s3_op) && line_scrubbed |-> !s3_done)
  else $error("%m: request to line %h decided while its scrub runs", s3_line);

  scrub_finds_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_kind == PIPE_SCRUB |-> s3_wbb_hit)
  else $error("%m: scrub of line %h finds no buffer entry", s3_line);

  wb_error_at_scrub_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_fault_valid && s3_fault_kind == FLT_WB_ERR |-> scrub_end_valid)
  else $error("%m: WB_ERR for line %h outside a scrub end", s3_line);

  scrub_end_reports :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_end_valid |-> s3_fault_valid && s3_fault_kind == FLT_WB_ERR)
  else $error("%m: scrub of line %h ended without WB_ERR", s3_line);

  // The last free buffer entry goes only to a fill of a buffered line whose B
  // is in, and the fill frees its tracker and pin in the same decision
  spare_entry_for_buffered_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_claim_new && !wbb_free_shared |->
      s3_kind == PIPE_REQUEST && s3_fill && s3_wbb_hit && wbb_acked[s3_wbb_idx] && s3_trk_free)
  else $error("%m: last buffer entry taken for line %h by an op other than a buffered fill",
              s3_claim_line);

  // A failed entry is pinned again only by a host read, whose fill needs no
  // victim entry. A device read's snoop that turns into a fill is not a request.
  no_new_pin_on_failed_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_kind == PIPE_REQUEST && s3_pin_valid && wbb_fault_wait[s3_pin_idx] |->
      s3_op inside {OP_H_RDSHARED, OP_H_RDOWN})
  else $error("%m: %s of line %h pins the failed buffer entry %0d", s3_op.name(), s3_line,
              s3_pin_idx);

  // A starved buffer takes no new pin of an entry still waiting for its B
  // from a device or WrLine miss, which would then wait for a victim entry
  no_unacked_pin_when_starved :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_kind == PIPE_REQUEST && s3_pin_valid && buffer_starved &&
      s3_op inside {OP_DEV_RD, OP_DEV_WR, OP_H_WRLINE} |-> wbb_acked[s3_pin_idx])
  else $error("%m: %s of line %h pins buffer entry %0d before its B while the buffer is starved",
              s3_op.name(), s3_line, s3_pin_idx);

  // Starvation bound
  localparam int unsigned STARVE_SLACK = 250;
  localparam int unsigned COUNT_W = 32;

  logic [COUNT_W-1:0] entry_age   [WBB_ENTRIES];
  logic [COUNT_W-1:0] latency_seen;
  logic [COUNT_W-1:0] latency_next;
  logic [COUNT_W-1:0] starved_run;

  // The write-back latency is the longest that any entry has waited for its
  // B so far, counted from its claim, including entries still waiting.
  always_comb begin
    latency_next = latency_seen;
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      if (entry_age[i] > latency_next) latency_next = entry_age[i];
    end
  end

  // A failed entry waits for its scrub, which can wait for the host, so a
  // starved run restarts while one is in the buffer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latency_seen <= '0;
      starved_run  <= '0;
      for (int i = 0; i < WBB_ENTRIES; i++) entry_age[i] <= '0;
    end else begin
      latency_seen <= latency_next;
      for (int i = 0; i < WBB_ENTRIES; i++) begin
        entry_age[i] <= (wbb_valid[i] && !wbb_acked[i]) ? entry_age[i] + 1'b1 : '0;
      end
      if (buffer_starved && !wbb_free_shared && wbb_fault_wait == '0) begin
        starved_run <= starved_run + 1'b1;
      end else begin
        starved_run <= '0;
      end
    end
  end

  starved_buffer_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      starved_run <= 2 * latency_seen + STARVE_SLACK)
  else $error("%m: starved buffer short of a second entry for %0d cycles at a B latency of %0d",
              starved_run, latency_seen);

endmodule

bind akm_bank_pipe akm_bank_scrub_chk u_akm_bank_scrub_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s3_valid(s3.valid),
    .s3_kind(s3.kind),
    .s3_fill(s3.fill),
    .s3_op(s3.ctl.op),
    .s3_line(s3.ctl.line),
    .s3_done(decision.done),
    .s3_wbb_hit(wbb_hit[0]),
    .s3_wbb_idx(wbb_idx[0]),
    .s3_trk_free(decision.trk_free_valid),
    .s3_claim_new(decision.claim.valid && decision.claim.allocate),
    .s3_claim_line(decision.claim.line),
    .s3_pin_valid(decision.pin_valid),
    .s3_pin_idx(decision.pin_idx),
    .wbb_free_shared(wbb_free_shared),
    .wbb_valid(wbb_valid),
    .wbb_acked(wbb_acked),
    .wbb_fault_wait(wbb_fault_wait),
    .buffer_starved(buffer_starved),
    .s3_fault_valid(decision.fault_valid),
    .s3_fault_kind(decision.fault.kind),
    .trk_valid(trk_valid),
    .trk_entry(trk_entry),
    .scrub_end_valid(scrub_end_valid)
);
