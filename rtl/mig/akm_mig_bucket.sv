// Migration token buckets, one per tenant.
// A bucket counts whole tokens with an 8-bit fraction, gains RATE / 256
// tokens every cycle and stops at its depth. The fraction's carry is added one
// cycle late, so no add in one stage is wider than the token count.
module akm_mig_bucket
  import akm_pkg::*;
  import akm_mig_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input akm_bucket_rate_t [NUM_TENANTS-1:0] rate,
    input logic [NUM_TENANTS-1:0][TOKEN_W-1:0] depth,

    input logic                charge_valid,
    input logic [TENANT_W-1:0] charge_tenant,
    input logic                refund_valid,
    input logic [TENANT_W-1:0] refund_tenant,

    output logic [NUM_TENANTS-1:0] tokens_ok,
    output logic [NUM_TENANTS-1:0] tokens_rich
);

  localparam int unsigned FRACTION_W = 8;
  localparam int unsigned SUM_W = TOKEN_W + 2;
  localparam logic [TOKEN_W-1:0] MIN_DEPTH = TOKEN_W'(PAGE_TOKENS);
  localparam logic signed [SUM_W-1:0] PAGE = SUM_W'(PAGE_TOKENS);
  localparam logic signed [SUM_W-1:0] RICH = SUM_W'(RICH_TOKENS);

  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] tokens;
  logic [NUM_TENANTS-1:0][FRACTION_W-1:0] fraction;
  logic [NUM_TENANTS-1:0] carry;

  for (genvar tenant = 0; tenant < NUM_TENANTS; tenant++) begin : g_tenant
    logic [TOKEN_W-1:0] full;
    logic [FRACTION_W:0] fraction_sum;
    logic signed [SUM_W-1:0] delta;
    logic signed [SUM_W-1:0] sum_kept;
    logic signed [SUM_W-1:0] sum_charged;
    logic [TOKEN_W-1:0] tokens_kept;
    logic [TOKEN_W-1:0] tokens_charged;
    logic full_kept;
    logic full_charged;
    logic ok_kept;
    logic ok_charged;
    logic rich_kept;
    logic rich_charged;
    logic reached_full;
    logic charged;
    logic refunded;
    logic unregulated;
    logic [TOKEN_W-1:0] tokens_refilled;
    logic ok_refilled;
    logic rich_refilled;
    logic rich_full;

    assign full = (depth[tenant] < MIN_DEPTH) ? MIN_DEPTH : depth[tenant];
    assign charged = charge_valid && (charge_tenant == TENANT_W'(tenant));
    assign refunded = refund_valid && (refund_tenant == TENANT_W'(tenant));
    assign unregulated = (rate[tenant].rate == '0);
    assign fraction_sum = {1'b0, fraction[tenant]} + {1'b0, rate[tenant].rate[FRACTION_W-1:0]};

    always_comb begin
      delta = SUM_W'(rate[tenant].rate[TOKEN_W-1:FRACTION_W]) + SUM_W'(carry[tenant]);
      if (refunded) begin
        delta = delta + PAGE;
      end
      sum_kept = $signed({2'b00, tokens[tenant]}) + delta;
      sum_charged = $signed({2'b00, tokens[tenant]}) + (delta - PAGE);
    end

    // Both outcomes of a charge are formed before the charge is known,
    // because it arrives late from the frame port through the start decision
    assign full_kept = (sum_kept >= $signed({2'b00, full}));
    assign full_charged = (sum_charged >= $signed({2'b00, full}));
    assign tokens_kept = (sum_kept < 0) ? '0 : sum_kept[TOKEN_W-1:0];
    assign tokens_charged = (sum_charged < 0) ? '0 : sum_charged[TOKEN_W-1:0];
    assign ok_kept = (sum_kept >= PAGE);
    assign ok_charged = (sum_charged >= PAGE);
    assign rich_kept = (sum_kept >= RICH);
    assign rich_charged = (sum_charged >= RICH);
    assign reached_full = charged ? full_charged : full_kept;

    // A refill still takes a charge of its own cycle, unless a refund meets it
    assign tokens_refilled = (charged && !refunded) ? full - MIN_DEPTH : full;
    assign ok_refilled = (tokens_refilled >= MIN_DEPTH);
    assign rich_refilled = ($signed({2'b00, tokens_refilled}) >= RICH);
    assign rich_full = ($signed({2'b00, full}) >= RICH);

    // A zero rate means unregulated, and the bucket stays full
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tokens[tenant] <= full;
        fraction[tenant] <= '0;
        carry[tenant] <= 1'b0;
        tokens_ok[tenant] <= 1'b1;
        tokens_rich[tenant] <= rich_full;
      end else begin
        // An unregulated tenant counts as rich whatever its depth
        if (unregulated) begin
          tokens[tenant] <= full;
          fraction[tenant] <= '0;
          carry[tenant] <= 1'b0;
          tokens_ok[tenant] <= 1'b1;
          tokens_rich[tenant] <= 1'b1;
        end else if (rate[tenant].refill) begin
          tokens[tenant] <= tokens_refilled;
          fraction[tenant] <= '0;
          carry[tenant] <= 1'b0;
          tokens_ok[tenant] <= ok_refilled;
          tokens_rich[tenant] <= rich_refilled;
        end else if (reached_full) begin
          tokens[tenant] <= full;
          fraction[tenant] <= '0;
          carry[tenant] <= 1'b0;
          tokens_ok[tenant] <= 1'b1;
          tokens_rich[tenant] <= rich_full;
        end else begin
          tokens[tenant] <= charged ? tokens_charged : tokens_kept;
          fraction[tenant] <= fraction_sum[FRACTION_W-1:0];
          carry[tenant] <= fraction_sum[FRACTION_W];
          tokens_ok[tenant] <= charged ? ok_charged : ok_kept;
          tokens_rich[tenant] <= charged ? rich_charged : rich_kept;
        end
      end
    end
  end

endmodule
