// Configuration limits on the per-tenant minimums and limits.
// We keep running sums of MSHR_MIN and FRAME_MIN, so judging a write needs one
// three-input add instead of a sum over all tenants. Control judges a write
// in its setup phase and registers the verdict for the access phase, and the
// sums follow every write that takes effect.
module akm_ctrl_limits
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_TENANTS-1:0][ MSHR_COUNT_W-1:0] mshr_min,
    input logic [NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] frame_min,
    input logic [FRAME_COUNT_W-1:0] frame_count,

    input logic [TENANT_W-1:0] tenant,
    input logic [FRAME_COUNT_W-1:0] value,
    input logic write_mshr_min,
    input logic write_mshr_max,
    input logic write_frame_min,
    input logic write_frame_count,
    input logic commit,

    output logic refused
);

  localparam int unsigned MSHR_SUM_W = MSHR_COUNT_W + TENANT_W;
  localparam int unsigned FRAME_SUM_W = FRAME_COUNT_W + TENANT_W;
  localparam logic [MSHR_SUM_W-1:0] MSHR_TOTAL = MSHR_SUM_W'(MSHRS);

  logic [MSHR_SUM_W-1:0] mshr_min_sum;
  logic [FRAME_SUM_W-1:0] frame_min_sum;
  logic [MSHR_SUM_W-1:0] mshr_min_sum_next;
  logic [FRAME_SUM_W-1:0] frame_min_sum_next;
  logic [MSHR_COUNT_W-1:0] mshr_value;
  logic [FRAME_COUNT_W-1:0] frame_value;
  logic [NUM_TENANTS-1:0] zero_min_next;

  assign mshr_value  = value[MSHR_COUNT_W-1:0];
  assign frame_value = value;

  // Sums as they would be after the write
  assign mshr_min_sum_next = mshr_min_sum - MSHR_SUM_W'(mshr_min[tenant])
      + MSHR_SUM_W'(mshr_value);
  assign frame_min_sum_next = frame_min_sum - FRAME_SUM_W'(frame_min[tenant])
      + FRAME_SUM_W'(frame_value);

  always_comb begin
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      zero_min_next[t] = (mshr_min[t] == '0);
    end
    zero_min_next[tenant] = (mshr_value == '0);
  end

  // Verdict
  // When the minimums take all 128 MSHRs, a tenant with no minimum of its
  // own could never take one.
  always_comb begin
    refused = 1'b0;
    if (write_mshr_max) begin
      refused = (mshr_value == '0);
    end
    if (write_mshr_min) begin
      refused = (mshr_min_sum_next > MSHR_TOTAL)
          || ((mshr_min_sum_next == MSHR_TOTAL) && (zero_min_next != '0));
    end
    if (write_frame_min) begin
      refused = (frame_min_sum_next > FRAME_SUM_W'(frame_count));
    end
    if (write_frame_count) begin
      refused = (frame_min_sum > FRAME_SUM_W'(frame_value));
    end
  end

  // Running sums
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mshr_min_sum  <= '0;
      frame_min_sum <= '0;
    end else if (commit) begin
      if (write_mshr_min) begin
        mshr_min_sum <= mshr_min_sum_next;
      end
      if (write_frame_min) begin
        frame_min_sum <= frame_min_sum_next;
      end
    end
  end

endmodule
