// Checker bound to akm_ctrl_faults
module akm_ctrl_faults_chk
  import akm_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(FAULT_DEPTH + 1)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [NUM_FAULT_SOURCES-1:0] fault_valid,
    input logic [NUM_FAULT_SOURCES-1:0] accepted,
    input logic                         pop,
    input logic                         head_valid,
    input logic [          COUNT_W-1:0] count,
    input logic                         overflow
);

  pop_only_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("%m: pop of an empty fault queue");

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= int'(FAULT_DEPTH))
  else $error("%m: fault count %0d", count);

  accepted_only_reported :
  assert property (@(posedge clk) disable iff (!rst_n) (accepted & ~fault_valid) == '0)
  else $error("%m: a fault was taken that no source reported");

  // Exactly as many faults are taken as were reported, up to the free entries
  take_all_that_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(accepted) == (($countones(fault_valid) < int'(FAULT_DEPTH) - int'(count)) ?
      $countones(fault_valid) : int'(FAULT_DEPTH) - int'(count)))
  else $error("%m: faults taken do not match those reported and the free entries");

  drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      overflow |-> int'(count) + $countones(accepted) == int'(FAULT_DEPTH))
  else $error("%m: a fault was dropped while the queue had room");

  drop_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      overflow == ((fault_valid & ~accepted) != '0))
  else $error("%m: overflow does not match the drops");

endmodule

bind akm_ctrl_faults akm_ctrl_faults_chk u_akm_ctrl_faults_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fault_valid(fault_valid),
    .accepted(accepted),
    .pop(pop),
    .head_valid(head_valid),
    .count(count),
    .overflow(overflow)
);
