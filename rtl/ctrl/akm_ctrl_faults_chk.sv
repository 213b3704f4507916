// Checker bound to akm_ctrl_faults.
module akm_ctrl_faults_chk
  import akm_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(FAULT_DEPTH + 1)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [NUM_FAULT_SOURCES-1:0] held_valid,
    input logic [NUM_FAULT_SOURCES-1:0] refused,
    input logic                         drain,
    input logic                         queue_ready,
    input logic                         pop,
    input logic                         head_valid,
    input logic [          COUNT_W-1:0] count,
    input logic                         overflow
);

  drain_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) drain == (held_valid != '0))
  else $error("%m: a held fault was not drained");

  pop_only_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("%m: pop of an empty fault queue");

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= int'(FAULT_DEPTH))
  else $error("%m: fault count %0d", count);

  drop_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      overflow == ((drain && !queue_ready) || refused != '0))
  else $error("%m: overflow does not match the drops");

  refused_only_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) (refused & ~held_valid) == '0)
  else $error("%m: fault refused by an empty holding register");

endmodule

bind akm_ctrl_faults akm_ctrl_faults_chk u_akm_ctrl_faults_chk (
    .clk(clk),
    .rst_n(rst_n),
    .held_valid(held_valid),
    .refused(refused),
    .drain(drain),
    .queue_ready(queue_ready),
    .pop(pop),
    .head_valid(head_valid),
    .count(count),
    .overflow(overflow)
);
