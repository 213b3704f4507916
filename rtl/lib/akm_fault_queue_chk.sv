// Checker bound to akm_fault_queue
module akm_fault_queue_chk #(
    parameter  int unsigned INPUTS        = 16,
    parameter  int unsigned DEPTH         = 16,
    parameter  bit          POP_FREES_NOW = 1'b0,
    localparam int unsigned COUNT_W       = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ INPUTS-1:0] report_valid,
    input logic [ INPUTS-1:0] taken,
    input logic               pop_fire,
    input logic [COUNT_W-1:0] count,
    input logic               overflow
);

  int room;

  assign room = int'(DEPTH) - int'(count) + ((POP_FREES_NOW && pop_fire) ? 1 : 0);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= int'(DEPTH))
  else $error("%m: %0d entries in a queue of %0d", count, DEPTH);

  taken_only_reported :
  assert property (@(posedge clk) disable iff (!rst_n) (taken & ~report_valid) == '0)
  else $error("%m: a report was taken that no input made");

  // Exactly as many reports are taken as fit, and the dropped ones are the
  // newest of the cycle
  take_all_that_fit :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      taken
  ) == (($countones(
      report_valid
  ) < room) ? $countones(
      report_valid
  ) : room))
  else $error("%m: reports taken do not match those made and the free entries");

  for (genvar j = 1; j < INPUTS; j++) begin : g_order
    drops_are_newest :
    assert property (@(posedge clk) disable iff (!rst_n)
        taken[j] |-> (report_valid[j-1:0] & ~taken[j-1:0]) == '0)
    else $error("%m: report %0d taken after an earlier one was dropped", j);
  end

  overflow_on_drop :
  assert property (@(posedge clk) disable iff (!rst_n) overflow == ((report_valid & ~taken) != '0))
  else $error("%m: overflow does not match the drops");

  count_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $past(
      rst_n
  ) |-> int'(count) == int'($past(
      count
  )) + $countones(
      $past(taken)
  ) - ($past(
      pop_fire
  ) ? 1 : 0))
  else $error("%m: count does not follow takes and pops");

endmodule

bind akm_fault_queue akm_fault_queue_chk #(
    .INPUTS(INPUTS),
    .DEPTH(DEPTH),
    .POP_FREES_NOW(POP_FREES_NOW)
) u_akm_fault_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .report_valid(report_valid),
    .taken(taken),
    .pop_fire(pop_fire),
    .count(count),
    .overflow(overflow)
);
