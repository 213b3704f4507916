// S3 view of the trackers, replay entries and write-back buffer entries that
// S2 found for an op, with the decision of the cycle before added. The S2
// compares are registered here. An entry found in S2 may have left since, and
// one taken by the last decision was not there to be found. The tracker is
// corrected on its way into the register, the others against the flops in S3.
module akm_bank_fwd
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // S2 compares
    input logic [      TRACKERS-1:0] s2_trk_match,
    input logic [REPLAY_ENTRIES-1:0] s2_rq_match,
    input logic                      s2_wbb_hit  [3],
    input logic [         WBB_W-1:0] s2_wbb_idx  [3],

    // Lines of the ops now in S2 and S3
    input logic [LINE_ADDR_W-1:0] s2_line,
    input logic [LINE_ADDR_W-1:0] line,
    input logic [LINE_ADDR_W-1:0] victim_line,
    input logic [LINE_ADDR_W-1:0] sf_victim_line,

    // What the decision in S3 takes this cycle
    input logic                   trk_alloc_valid,
    input logic [  TRACKER_W-1:0] trk_alloc_idx,
    input logic [LINE_ADDR_W-1:0] trk_alloc_line,
    input logic                   trk_free_valid,
    input logic [  TRACKER_W-1:0] trk_free_idx,
    input logic                   rq_insert_valid,
    input logic [   REPLAY_W-1:0] rq_insert_idx,
    input logic                   claim_alloc_valid,
    input logic [      WBB_W-1:0] claim_idx,
    input logic [LINE_ADDR_W-1:0] claim_line,

    // Trackers
    output logic                 trk_hit,
    output logic [TRACKER_W-1:0] trk_idx,

    // Replay queue: the youngest waiting request to the line
    input  logic [REPLAY_ENTRIES-1:0] rq_valid,
    input  logic [REPLAY_ENTRIES-1:0] rq_has_next,
    output logic                      tail_valid,
    output logic [      REPLAY_W-1:0] tail_idx,

    // Write-back buffer: own line, bank victim or probed line, filter victim
    input  logic [WBB_ENTRIES-1:0] wbb_valid,
    input  logic [WBB_ENTRIES-1:0] wbb_writable,
    input  logic                   wbb_free_any,
    output logic                   wbb_hit     [3],
    output logic [      WBB_W-1:0] wbb_idx     [3],
    output logic                   wbb_ok      [3]
);

  logic s2_trk_hit;
  logic [TRACKER_W-1:0] s2_trk_idx;
  logic alloc_same_line;
  logic s2_trk_freed;
  logic s2_tail_hit;
  logic [REPLAY_W-1:0] s2_tail_idx;
  logic trk_hit_q;
  logic [TRACKER_W-1:0] trk_idx_q;
  logic tail_hit_q;
  logic [REPLAY_W-1:0] tail_idx_q;
  logic wbb_hit_q[3];
  logic [WBB_W-1:0] wbb_idx_q[3];

  logic last_rq_valid;
  logic [REPLAY_W-1:0] last_rq_idx;
  logic [LINE_ADDR_W-1:0] last_rq_line;
  logic last_claim_valid;
  logic [WBB_W-1:0] last_claim_idx;
  logic [LINE_ADDR_W-1:0] last_claim_line;

  logic last_rq_hit;
  logic [LINE_ADDR_W-1:0] wbb_line[3];

  // S2 results are encoded before they are registered. A line has at most one
  // tracker and one chain tail, so the matches are one-hot and an OR of the
  // indices encodes them without a priority chain.
  always_comb begin
    s2_trk_hit = 1'b0;
    s2_trk_idx = '0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (s2_trk_match[i]) begin
        s2_trk_hit = 1'b1;
        s2_trk_idx = s2_trk_idx | TRACKER_W'(i);
      end
    end
    s2_tail_hit = 1'b0;
    s2_tail_idx = '0;
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      if (s2_rq_match[i] && !rq_has_next[i]) begin
        s2_tail_hit = 1'b1;
        s2_tail_idx = s2_tail_idx | REPLAY_W'(i);
      end
    end
  end

  // Trackers. The register takes the tracker that the decision of this cycle
  // allocates for the S2 line, and drops the one found in S2 if the decision
  // frees it. The tracker index then leaves a flop in S3, because it fans out
  // to every tracker field the decision reads.
  assign alloc_same_line = trk_alloc_valid && trk_alloc_line == s2_line;
  assign s2_trk_freed = trk_free_valid && trk_free_idx == s2_trk_idx;

  // S2 results and the last decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trk_hit_q <= 1'b0;
      tail_hit_q <= 1'b0;
      wbb_hit_q <= '{default: 1'b0};
      last_rq_valid <= 1'b0;
      last_claim_valid <= 1'b0;
    end else begin
      trk_hit_q <= alloc_same_line || (s2_trk_hit && !s2_trk_freed);
      tail_hit_q <= s2_tail_hit;
      wbb_hit_q <= s2_wbb_hit;
      last_rq_valid <= rq_insert_valid;
      last_claim_valid <= claim_alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    wbb_idx_q <= s2_wbb_idx;
    trk_idx_q <= alloc_same_line ? trk_alloc_idx : s2_trk_idx;
    tail_idx_q <= s2_tail_idx;
    last_rq_idx <= rq_insert_idx;
    last_rq_line <= line;
    last_claim_idx <= claim_idx;
    last_claim_line <= claim_line;
  end

  assign trk_hit = trk_hit_q;
  assign trk_idx = trk_idx_q;

  // Replay entries: the tail of the line's chain. An entry the last decision
  // inserted for this line is the new tail, and a tail it released is gone.
  assign last_rq_hit = last_rq_valid && last_rq_line == line;
  assign tail_valid = last_rq_hit || (tail_hit_q && rq_valid[tail_idx_q] && !rq_has_next[tail_idx_q]);
  assign tail_idx = last_rq_hit ? last_rq_idx : tail_idx_q;

  // Write-back buffer
  assign wbb_line[0] = line;
  assign wbb_line[1] = victim_line;
  assign wbb_line[2] = sf_victim_line;

  always_comb begin
    for (int l = 0; l < 3; l++) begin
      if (last_claim_valid && last_claim_line == wbb_line[l]) begin
        wbb_hit[l] = 1'b1;
        wbb_idx[l] = last_claim_idx;
      end else begin
        wbb_hit[l] = wbb_hit_q[l] && wbb_valid[wbb_idx_q[l]];
        wbb_idx[l] = wbb_idx_q[l];
      end
      wbb_ok[l] = wbb_hit[l] ? wbb_writable[wbb_idx[l]] : wbb_free_any;
    end
  end

endmodule
