// Checker bound to akm_host_fault_queue.
module akm_host_fault_queue_chk #(
    parameter  int unsigned INPUTS  = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [INPUTS-1:0] report_valid,
    input logic [INPUTS-1:0] taken,
    input logic [COUNT_W-1:0] count,
    input logic fault_valid
);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= int'(DEPTH))
  else $error("%m: %0d entries in a queue of %0d", count, DEPTH);

  // Only the newest reports of a cycle are dropped: a report is taken only
  // if every valid report ahead of it was
  for (genvar j = 1; j < INPUTS; j++) begin : g_order
    drops_are_newest :
    assert property (@(posedge clk) disable iff (!rst_n)
        taken[j] |-> (report_valid[j-1:0] & ~taken[j-1:0]) == '0)
    else $error("%m: report %0d taken after an earlier one was dropped", j);
  end

  // Nothing is dropped while there is room
  no_drop_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) + $countones(
      report_valid
  ) <= int'(DEPTH) |-> taken == report_valid)
  else $error("%m: report dropped with room in the queue");

  one_out_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) count != '0 |=> fault_valid)
  else $error("%m: entry waiting but nothing sent");

endmodule

bind akm_host_fault_queue akm_host_fault_queue_chk #(
    .INPUTS(INPUTS),
    .DEPTH (DEPTH)
) u_akm_host_fault_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .report_valid(report_valid),
    .taken(taken),
    .count(count),
    .fault_valid(fault_valid)
);
