// Checker bound to akm_ctrl_limits
module akm_ctrl_limits_chk
  import akm_pkg::*;
#(
    parameter int unsigned MSHR_SUM_W  = 12,
    parameter int unsigned FRAME_SUM_W = 27
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] mshr_min,
    input logic [NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] frame_min,
    input logic [FRAME_COUNT_W-1:0] frame_count,
    input logic [MSHR_SUM_W-1:0] mshr_min_sum,
    input logic [FRAME_SUM_W-1:0] frame_min_sum
);

  logic [MSHR_SUM_W-1:0] mshr_total;
  logic [FRAME_SUM_W-1:0] frame_total;
  logic any_zero_min;

  always_comb begin
    mshr_total = '0;
    frame_total = '0;
    any_zero_min = 1'b0;
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      mshr_total = mshr_total + MSHR_SUM_W'(mshr_min[t]);
      frame_total = frame_total + FRAME_SUM_W'(frame_min[t]);
      any_zero_min = any_zero_min || (mshr_min[t] == '0);
    end
  end

  // The running sums follow the registers
  mshr_sum_exact :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_min_sum == mshr_total)
  else $error("%m: running MSHR minimum sum %0d, registers add up to %0d", mshr_min_sum, mshr_total);

  frame_sum_exact :
  assert property (@(posedge clk) disable iff (!rst_n) frame_min_sum == frame_total)
  else $error("%m: running frame minimum sum %0d, registers add up to %0d", frame_min_sum,
              frame_total);

  // The configuration always keeps the limits
  mshrs_not_overbooked :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_total < MSHR_SUM_W'(MSHRS) || (mshr_total == MSHR_SUM_W'(MSHRS) && !any_zero_min))
  else $error("%m: MSHR minimums add up to %0d", mshr_total);

  frames_not_overbooked :
  assert property (@(posedge clk) disable iff (!rst_n) frame_total <= FRAME_SUM_W'(frame_count))
  else $error("%m: frame minimums add up to %0d of %0d frames", frame_total, frame_count);

endmodule

bind akm_ctrl_limits akm_ctrl_limits_chk #(
    .MSHR_SUM_W (MSHR_SUM_W),
    .FRAME_SUM_W(FRAME_SUM_W)
) u_akm_ctrl_limits_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mshr_min(mshr_min),
    .frame_min(frame_min),
    .frame_count(frame_count),
    .mshr_min_sum(mshr_min_sum),
    .frame_min_sum(frame_min_sum)
);
