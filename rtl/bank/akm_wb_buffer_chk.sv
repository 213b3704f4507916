// Write-back buffer rules, bound into every akm_wb_buffer
module akm_wb_buffer_chk
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [WBB_ENTRIES-1:0] valid,
    input logic                   free_shared,
    input logic [LINE_ADDR_W-1:0] line       [WBB_ENTRIES],
    input logic [WBB_ENTRIES-1:0] retire,
    input logic [WBB_ENTRIES-1:0] fault_wait,
    input logic [WBB_ENTRIES-1:0] scrub_busy,
    input logic [WBB_ENTRIES-1:0] has_data,
    input logic                   ack_valid,
    input logic [      WBB_W-1:0] ack_idx,
    input logic                   ack_err,
    input logic                   release_valid,
    input logic [      WBB_W-1:0] release_idx,
    input logic                   scrub_take,
    input logic [      WBB_W-1:0] scrub_idx,
    input logic                   scrub_back_valid,
    input logic [      WBB_W-1:0] scrub_back_idx,
    input logic                   scrub_end_valid,
    input logic [      WBB_W-1:0] scrub_end_idx,
    input logic                   query_valid,
    input logic [LINE_ADDR_W-1:0] query_line,
    input logic                   query_busy
);

  logic held_now;

  always_comb begin
    held_now = 1'b0;
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      if (valid[i] && line[i] == query_line) begin
        held_now = 1'b1;
      end
    end
  end

  // busy answers the query of the cycle before, for the entries held then
  query_answered :
  assert property (@(posedge clk) disable iff (!rst_n) query_valid |=> query_busy == $past(
      held_now
  ))
  else $error("%m: busy does not match the buffer in the query cycle");

  no_busy_without_query :
  assert property (@(posedge clk) disable iff (!rst_n) !query_valid |=> !query_busy)
  else $error("%m: busy without a query");

  spare_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_shared == ($countones(~valid) >= 2))
  else $error("%m: free_shared %0b with %0d entries free", free_shared, $countones(~valid));

  // One entry per line
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < WBB_ENTRIES; i++) begin
        for (int j = i + 1; j < WBB_ENTRIES; j++) begin
          one_entry_per_line :
          assert (!(valid[i] && valid[j] && line[i] == line[j]))
          else $error("%m: entries %0d and %0d both hold line %h", i, j, line[i]);
        end
      end
    end
  end

  // A failed entry stays valid until its scrub has ended, and its scrub ends
  // exactly once between the failure and the entry's release
  logic [WBB_ENTRIES-1:0] failed;
  logic [WBB_ENTRIES-1:0] scrubbed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed   <= '0;
      scrubbed <= '0;
    end else begin
      if (scrub_end_valid) begin
        assert (failed[scrub_end_idx] && !scrubbed[scrub_end_idx] && fault_wait[scrub_end_idx])
        else $error("%m: scrub of entry %0d ended without a failed write waiting", scrub_end_idx);
        scrubbed[scrub_end_idx] <= 1'b1;
      end
      for (int i = 0; i < WBB_ENTRIES; i++) begin
        if (retire[i]) begin
          assert (!failed[i] || scrubbed[i] || (scrub_end_valid && scrub_end_idx == WBB_W'(i)))
          else $error("%m: entry %0d freed before the scrub of its failed write", i);
          failed[i]   <= 1'b0;
          scrubbed[i] <= 1'b0;
        end
      end
      if (ack_valid && ack_err) begin
        assert (valid[ack_idx])
        else $error("%m: failed B for free entry %0d", ack_idx);
        failed[ack_idx]   <= 1'b1;
        scrubbed[ack_idx] <= 1'b0;
      end
    end
  end

  scrub_taken_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_take |-> fault_wait[scrub_idx] && !scrub_busy[scrub_idx])
  else $error("%m: scrub offered for an entry with no failed write waiting");

  scrub_back_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_back_valid |-> scrub_busy[scrub_back_idx] && fault_wait[scrub_back_idx])
  else $error("%m: scrub came back for an entry that had none in flight");

  scrub_end_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_end_valid |-> scrub_busy[scrub_end_idx])
  else $error("%m: scrub ended for an entry that had none in flight");

  failed_not_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !has_data[release_idx] |-> !fault_wait[release_idx])
  else $error("%m: entry %0d with a failed write released", release_idx);

endmodule

bind akm_wb_buffer akm_wb_buffer_chk u_akm_wb_buffer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid),
    .free_shared(free_shared),
    .line(line),
    .retire(retire),
    .fault_wait(fault_wait),
    .scrub_busy(scrub_busy),
    .has_data(has_data),
    .ack_valid(ack_valid),
    .ack_idx(ack_idx),
    .ack_err(ack_err),
    .release_valid(release_valid),
    .release_idx(release_idx),
    .scrub_take(scrub_valid && scrub_take),
    .scrub_idx(fault_idx),
    .scrub_back_valid(scrub_back_valid),
    .scrub_back_idx(scrub_back_idx),
    .scrub_end_valid(scrub_end_valid),
    .scrub_end_idx(scrub_end_idx),
    .query_valid(query_valid),
    .query_line(query_line),
    .query_busy(query_busy)
);
