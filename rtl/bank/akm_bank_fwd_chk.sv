// S3 corrections of akm_bank_fwd, bound into every akm_bank_pipe so that
// the trackers are checked against their valid bits
module akm_bank_fwd_chk
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [      TRACKERS-1:0] s2_trk_match,
    input logic [REPLAY_ENTRIES-1:0] s2_rq_match,
    input logic [   LINE_ADDR_W-1:0] line,
    input logic                      trk_alloc_valid,
    input logic [     TRACKER_W-1:0] trk_alloc_idx,
    input logic [   LINE_ADDR_W-1:0] trk_alloc_line,
    input logic                      rq_insert_valid,
    input logic [      REPLAY_W-1:0] rq_insert_idx,
    input logic [      TRACKERS-1:0] trk_valid,
    input logic                      trk_hit,
    input logic [     TRACKER_W-1:0] trk_idx,
    input logic [REPLAY_ENTRIES-1:0] rq_valid,
    input logic [REPLAY_ENTRIES-1:0] rq_has_next,
    input logic                      tail_valid,
    input logic [      REPLAY_W-1:0] tail_idx
);

  // The encoders rely on these being one-hot
  one_tracker_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(s2_trk_match))
  else $error("%m: two trackers match one line");

  one_chain_tail :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(s2_rq_match & ~rq_has_next))
  else $error("%m: two replay chain tails for one line");

  // The same result from the registered match vectors, corrected in S3
  logic [TRACKERS-1:0] trk_match_q;
  logic [REPLAY_ENTRIES-1:0] rq_match_q;
  logic last_trk_valid;
  logic [TRACKER_W-1:0] last_trk_idx;
  logic [LINE_ADDR_W-1:0] last_trk_line;
  logic last_rq_valid;
  logic [REPLAY_W-1:0] last_rq_idx;
  logic [LINE_ADDR_W-1:0] last_rq_line;
  logic [TRACKERS-1:0] trk_now;
  logic [REPLAY_ENTRIES-1:0] tail_now;

  always @(posedge clk) begin
    trk_match_q <= s2_trk_match;
    rq_match_q <= s2_rq_match;
    last_trk_valid <= rst_n && trk_alloc_valid;
    last_trk_idx <= trk_alloc_idx;
    last_trk_line <= trk_alloc_line;
    last_rq_valid <= rst_n && rq_insert_valid;
    last_rq_idx <= rq_insert_idx;
    last_rq_line <= line;
  end

  always_comb begin
    trk_now = trk_match_q & trk_valid;
    if (last_trk_valid && last_trk_line == line) begin
      trk_now[last_trk_idx] = 1'b1;
    end
    tail_now = rq_match_q & rq_valid;
    if (last_rq_valid && last_rq_line == line) begin
      tail_now[last_rq_idx] = 1'b1;
    end
    tail_now = tail_now & ~rq_has_next;
  end

  tracker_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_hit == (trk_now != '0) && (!trk_hit || trk_now[trk_idx]))
  else $error("%m: tracker %0d (hit %0b) differs from the match vector", trk_idx, trk_hit);

  tail_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_valid == (tail_now != '0) && (!tail_valid || tail_now[tail_idx]))
  else $error("%m: chain tail %0d (valid %0b) differs from the match vector", tail_idx, tail_valid);

endmodule

bind akm_bank_pipe akm_bank_fwd_chk u_akm_bank_fwd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s2_trk_match(trk_lookup_match),
    .s2_rq_match(rq_lookup_match),
    .line(s3.ctl.line),
    .trk_alloc_valid(decision.trk_alloc_valid),
    .trk_alloc_idx(decision.trk_alloc_idx),
    .trk_alloc_line(decision.trk_alloc_entry.line),
    .rq_insert_valid(rq_insert_valid && !akm_bank_pkg::is_probe_op(s3.ctl.op)),
    .rq_insert_idx(rq_free_idx),
    .trk_valid(trk_valid),
    .trk_hit(trk_hit),
    .trk_idx(trk_idx),
    .rq_valid(rq_valid),
    .rq_has_next(rq_has_next),
    .tail_valid(tail_valid),
    .tail_idx(tail_idx)
);
