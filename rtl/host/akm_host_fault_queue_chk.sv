// Checker bound to akm_host_fault_queue
module akm_host_fault_queue_chk
  import akm_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     overflow,
    input logic                     head_valid,
    input logic       [COUNT_W-1:0] count,
    input logic                     fault_valid,
    input akm_fault_e               fault_kind
);

  // Every drop is followed by an overflow report two cycles later, one to
  // register the drop and one for the output register
  drop_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      overflow |-> ##2 fault_valid && (fault_kind == FLT_NONE))
  else $error("%m: a dropped report was not sent on as an overflow");

  overflow_report_only_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid && (fault_kind == FLT_NONE) |-> $past(
      overflow, 2
  ))
  else $error("%m: overflow report without a drop");

  // Entries keep moving
  entry_sent :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |=> fault_valid)
  else $error("%m: entry waiting but nothing sent");

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= int'(DEPTH))
  else $error("%m: %0d entries in a queue of %0d", count, DEPTH);

endmodule

bind akm_host_fault_queue akm_host_fault_queue_chk #(
    .DEPTH(DEPTH)
) u_akm_host_fault_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .overflow(overflow),
    .head_valid(head_valid),
    .count(count),
    .fault_valid(fault_valid),
    .fault_kind(fault.kind)
);
