// Per-tenant frame counts, the free count and the registered avail vector.
// The sum of unused minimums goes through a four-stage adder tree, so avail
// is held low for SETTLE_CYCLES after any count or limit changes and every
// grant is decided on settled numbers.
module akm_frame_quota
  import akm_pkg::*;
  import akm_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [  NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] frame_quota,
    input logic [  NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] frame_min,
    input logic [FRAME_COUNT_W-1:0]                    frame_count,

    // Count changes
    input logic                     rebuild_start,
    input logic                     take,
    input logic [     TENANT_W-1:0] take_tenant,
    input logic                     take_return,
    input logic [     TENANT_W-1:0] take_return_tenant,
    input logic                     release_valid,
    input logic [     TENANT_W-1:0] release_tenant,
    input logic                     keep,
    input logic [     TENANT_W-1:0] keep_tenant,
    input logic                     freed,
    input logic [    ENTRY_IDX_W:0] lost,
    input logic [FRAME_COUNT_W-1:0] dropped,

    input  logic                                        grant_open,
    output logic [  NUM_TENANTS-1:0]                    avail,
    output logic [  NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] held,
    output logic [FRAME_COUNT_W-1:0]                    free_frames
);

  localparam int unsigned SUM_W = FRAME_COUNT_W + 4;

  logic [NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] quota_q;
  logic [NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] min_q;
  logic limits_changed;
  logic counts_changed;
  logic [SETTLE_W-1:0] settle;

  logic [NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] unused;
  logic [NUM_TENANTS-1:0] below_min;
  logic [NUM_TENANTS-1:0] under_quota;
  logic [7:0][SUM_W-1:0] sum8;
  logic [3:0][SUM_W-1:0] sum4;
  logic [1:0][SUM_W-1:0] sum2;
  logic [SUM_W-1:0] sum1;
  logic spare;
  logic [NUM_TENANTS-1:0] avail_q;

  logic [FRAME_COUNT_W-1:0] free_up;
  logic [FRAME_COUNT_W-1:0] free_down;

  // Limits seen last cycle
  always_ff @(posedge clk) begin
    quota_q <= frame_quota;
    min_q   <= frame_min;
  end

  assign limits_changed = (quota_q != frame_quota) || (min_q != frame_min);
  assign counts_changed = rebuild_start || take || take_return || release_valid || keep || freed
      || (lost != '0) || (dropped != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle <= SETTLE_W'(SETTLE_CYCLES);
    end else if (counts_changed || limits_changed) begin
      settle <= SETTLE_W'(SETTLE_CYCLES);
    end else if (settle != '0) begin
      settle <= settle - 1'b1;
    end
  end

  // Held frames per tenant
  always_ff @(posedge clk) begin
    if (!rst_n || rebuild_start) begin
      held <= '0;
    end else begin
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        logic up;
        logic [1:0] down;
        up = (take && (take_tenant == TENANT_W'(tenant)))
            || (keep && (keep_tenant == TENANT_W'(tenant)));
        down = 2'((take_return && (take_return_tenant == TENANT_W'(tenant))))
            + 2'((release_valid && (release_tenant == TENANT_W'(tenant))));
        held[tenant] <= held[tenant] + FRAME_COUNT_W'(up) - FRAME_COUNT_W'(down);
      end
    end
  end

  // Free frames, the frontier included
  assign free_up   = FRAME_COUNT_W'(freed);
  assign free_down = FRAME_COUNT_W'(take) + FRAME_COUNT_W'(keep) + FRAME_COUNT_W'(lost) + dropped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_frames <= '0;
    end else if (rebuild_start) begin
      free_frames <= frame_count;
    end else begin
      free_frames <= free_frames + free_up - free_down;
    end
  end

  // Stage 1: per-tenant room
  always_ff @(posedge clk) begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      below_min[tenant] <= (held[tenant] < frame_min[tenant]);
      under_quota[tenant] <= (held[tenant] < frame_quota[tenant]);
      unused[tenant] <= (held[tenant] < frame_min[tenant]) ? frame_min[tenant] - held[tenant] : '0;
    end
  end

  // Stages 2 to 5: sum of unused minimums
  always_ff @(posedge clk) begin
    for (int index = 0; index < 8; index++) begin
      sum8[index] <= SUM_W'(unused[2*index]) + SUM_W'(unused[2*index+1]);
    end
    for (int index = 0; index < 4; index++) begin
      sum4[index] <= sum8[2*index] + sum8[2*index+1];
    end
    for (int index = 0; index < 2; index++) begin
      sum2[index] <= sum4[2*index] + sum4[2*index+1];
    end
    sum1 <= sum2[0] + sum2[1];
  end

  // Stage 6: a frame beyond every unused minimum
  always_ff @(posedge clk) begin
    spare   <= (SUM_W'(free_frames) > sum1);
    avail_q <= under_quota & (below_min | {NUM_TENANTS{spare}});
  end

  assign avail = (grant_open && (settle == '0)) ? avail_q : '0;

endmodule
