// S3 view of the trackers, replay entries and write-back buffer entries that
// S2 found for an op, with the decision of the cycle before added. An entry
// found in S2 may have left since, and one taken a cycle ago was not there to
// be found.
module akm_bank_fwd
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic [LINE_ADDR_W-1:0] line,
    input logic [LINE_ADDR_W-1:0] victim_line,
    input logic [LINE_ADDR_W-1:0] sf_victim_line,

    // Trackers
    input  logic [   TRACKERS-1:0] trk_match_q,
    input  logic [   TRACKERS-1:0] trk_valid,
    input  logic                   fwd_trk_valid,
    input  logic [  TRACKER_W-1:0] fwd_trk_idx,
    input  logic [LINE_ADDR_W-1:0] fwd_trk_line,
    output logic                   trk_hit,
    output logic [  TRACKER_W-1:0] trk_idx,

    // Replay queue: the youngest waiting request to the line
    input  logic [REPLAY_ENTRIES-1:0] rq_match_q,
    input  logic [REPLAY_ENTRIES-1:0] rq_valid,
    input  logic [REPLAY_ENTRIES-1:0] rq_has_next,
    input  logic                      fwd_rq_valid,
    input  logic [      REPLAY_W-1:0] fwd_rq_idx,
    input  logic [   LINE_ADDR_W-1:0] fwd_rq_line,
    output logic                      tail_valid,
    output logic [      REPLAY_W-1:0] tail_idx,

    // Write-back buffer: own line, bank victim or probed line, filter victim
    input  logic                   wbb_hit_q      [3],
    input  logic [      WBB_W-1:0] wbb_idx_q      [3],
    input  logic [WBB_ENTRIES-1:0] wbb_valid,
    input  logic [WBB_ENTRIES-1:0] wbb_writable,
    input  logic                   wbb_free_any,
    input  logic                   fwd_claim_valid,
    input  logic [      WBB_W-1:0] fwd_claim_idx,
    input  logic [LINE_ADDR_W-1:0] fwd_claim_line,
    output logic                   wbb_hit        [3],
    output logic [      WBB_W-1:0] wbb_idx        [3],
    output logic                   wbb_ok         [3]
);

  logic [TRACKERS-1:0] trk_match;
  logic [REPLAY_ENTRIES-1:0] rq_match;
  logic [LINE_ADDR_W-1:0] wbb_line[3];

  // Trackers
  always_comb begin
    trk_match = trk_match_q & trk_valid;
    if (fwd_trk_valid && fwd_trk_line == line) begin
      trk_match[fwd_trk_idx] = 1'b1;
    end
    trk_hit = 1'b0;
    trk_idx = '0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (trk_match[i]) begin
        trk_hit = 1'b1;
        trk_idx = TRACKER_W'(i);
      end
    end
  end

  // Replay entries
  always_comb begin
    rq_match = rq_match_q & rq_valid;
    if (fwd_rq_valid && fwd_rq_line == line) begin
      rq_match[fwd_rq_idx] = 1'b1;
    end
    tail_valid = 1'b0;
    tail_idx   = '0;
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      if (rq_match[i] && !rq_has_next[i]) begin
        tail_valid = 1'b1;
        tail_idx   = REPLAY_W'(i);
      end
    end
  end

  // Write-back buffer
  assign wbb_line[0] = line;
  assign wbb_line[1] = victim_line;
  assign wbb_line[2] = sf_victim_line;

  always_comb begin
    for (int l = 0; l < 3; l++) begin
      if (fwd_claim_valid && fwd_claim_line == wbb_line[l]) begin
        wbb_hit[l] = 1'b1;
        wbb_idx[l] = fwd_claim_idx;
      end else begin
        wbb_hit[l] = wbb_hit_q[l] && wbb_valid[wbb_idx_q[l]];
        wbb_idx[l] = wbb_idx_q[l];
      end
      wbb_ok[l] = wbb_hit[l] ? wbb_writable[wbb_idx[l]] : wbb_free_any;
    end
  end

endmodule
