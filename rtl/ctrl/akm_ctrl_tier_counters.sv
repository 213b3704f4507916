// Tiering counters, 32 bits, wrapping: promotions and demotions per tenant,
// dropped candidates and untracked hotness updates.
// Events are registered first and added to the low half of a counter; its
// carry reaches the high half a cycle later, so no add is wider than 17 bits.
// Reads see the high half with a pending carry already folded in.
module akm_ctrl_tier_counters
  import akm_pkg::*;
  import akm_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    akm_tier_stat_if.ctrl tier,

    input logic [NUM_COUNTERS-1:0] write_valid,
    input logic [  APB_DATA_W-1:0] write_value,

    input  logic [  TENANT_W-1:0] read_tenant,
    output logic [APB_DATA_W-1:0] promotions_value,
    output logic [APB_DATA_W-1:0] demotions_value,
    output logic [APB_DATA_W-1:0] dropped_value,
    output logic [APB_DATA_W-1:0] untracked_value
);

  localparam int unsigned HALF_W = APB_DATA_W / 2;
  localparam int unsigned DELTA_W = 4;

  logic [NUM_COUNTERS-1:0][DELTA_W-1:0] delta_q;
  logic [NUM_COUNTERS-1:0][HALF_W-1:0] low;
  logic [NUM_COUNTERS-1:0][HALF_W-1:0] high;
  logic [NUM_COUNTERS-1:0] carry_q;
  logic [NUM_COUNTERS-1:0][HALF_W-1:0] high_folded;
  logic [NUM_COUNTERS-1:0][APB_DATA_W-1:0] count;

  // We fold the carry in per counter, ahead of the read select, because
  // behind the select the add sat on the APB address path. It is the same add
  // that updates the high half.
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_fold
    assign high_folded[index] = high[index] + HALF_W'(carry_q[index]);
    assign count[index] = {high_folded[index], low[index]};
  end

  // Events of this cycle per counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delta_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
        delta_q[PROMOTIONS_FIRST+t] <= DELTA_W'(tier.promoted
                                               && (tier.promoted_tenant == TENANT_W'(t)));
        delta_q[DEMOTIONS_FIRST+t] <= DELTA_W'(tier.demoted
                                              && (tier.demoted_tenant == TENANT_W'(t)));
      end
      delta_q[COUNTER_DROPPED]   <= DELTA_W'(tier.hot_dropped) + DELTA_W'(tier.mig_dropped);
      delta_q[COUNTER_UNTRACKED] <= DELTA_W'(tier.untracked);
    end
  end

  // A write replaces the count, and events in flight land on top of it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low <= '0;
      high <= '0;
      carry_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NUM_COUNTERS; index++) begin
        logic [HALF_W:0] low_sum;
        low_sum = {1'b0, write_valid[index] ? write_value[HALF_W-1:0] : low[index]}
            + (HALF_W + 1)'(delta_q[index]);
        low[index] <= low_sum[HALF_W-1:0];
        carry_q[index] <= low_sum[HALF_W];
        high[index] <= write_valid[index] ? write_value[APB_DATA_W-1:HALF_W] : high_folded[index];
      end
    end
  end

  // Read ports
  logic [NUM_TENANTS-1:0][APB_DATA_W-1:0] promotions;
  logic [NUM_TENANTS-1:0][APB_DATA_W-1:0] demotions;

  assign promotions = count[PROMOTIONS_FIRST+:NUM_TENANTS];
  assign demotions = count[DEMOTIONS_FIRST+:NUM_TENANTS];
  assign promotions_value = promotions[read_tenant];
  assign demotions_value = demotions[read_tenant];
  assign dropped_value    = count[COUNTER_DROPPED];
  assign untracked_value  = count[COUNTER_UNTRACKED];

endmodule
