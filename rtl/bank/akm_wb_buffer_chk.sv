// Write-back buffer rules, bound into every akm_wb_buffer
module akm_wb_buffer_chk
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [WBB_ENTRIES-1:0] valid,
    input logic [LINE_ADDR_W-1:0] line       [WBB_ENTRIES],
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

endmodule

bind akm_wb_buffer akm_wb_buffer_chk u_akm_wb_buffer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid),
    .line(line),
    .query_valid(query_valid),
    .query_line(query_line),
    .query_busy(query_busy)
);
