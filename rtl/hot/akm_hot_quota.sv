// Hotness table entry counts per tenant and the allocation grants.
// Every sub-table asks in its update stage before it adds an entry to a
// tenant. A grant counts the entries already held, the grants of the cycle
// before that are still on their way into the counts, and the grants to lower
// sub-tables in this cycle, so a tenant never goes past HOT_QUOTA. Freed
// entries come back through the counts one cycle later.
module akm_hot_quota
  import akm_pkg::*;
  import akm_hot_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_TENANTS-1:0][HOT_QUOTA_W-1:0] quota,

    input  logic [HOT_SUBTABLES-1:0]               alloc_request,
    input  logic [HOT_SUBTABLES-1:0][TENANT_W-1:0] alloc_tenant,
    output logic [HOT_SUBTABLES-1:0]               alloc_grant,

    input logic [HOT_SUBTABLES-1:0]                             event_alloc,
    input logic [HOT_SUBTABLES-1:0][TENANT_W-1:0]               event_alloc_tenant,
    input logic [HOT_SUBTABLES-1:0][HOT_WAYS-1:0]               event_free,
    input logic [HOT_SUBTABLES-1:0][HOT_WAYS-1:0][TENANT_W-1:0] event_free_tenant,

    output logic [NUM_TENANTS-1:0][HOT_QUOTA_W-1:0] entries,
    output logic [NUM_TENANTS-1:0]                  over_quota
);

  localparam int unsigned SMALL_W = $clog2(2 * HOT_SUBTABLES);
  localparam int unsigned FREE_W = $clog2(HOT_SUBTABLES * HOT_WAYS + 1);
  localparam int unsigned WIDE_W = HOT_QUOTA_W + 1;

  logic [HOT_SUBTABLES-1:0][SMALL_W-1:0] ahead;
  logic [  NUM_TENANTS-1:0][SMALL_W-1:0] added;
  logic [  NUM_TENANTS-1:0][ FREE_W-1:0] freed;

  // Grants
  always_comb begin
    for (int sub = 0; sub < HOT_SUBTABLES; sub++) begin
      ahead[sub] = '0;
      for (int other = 0; other < HOT_SUBTABLES; other++) begin
        if (event_alloc[other] && (event_alloc_tenant[other] == alloc_tenant[sub])) begin
          ahead[sub] = ahead[sub] + 1'b1;
        end
        if ((other < sub) && alloc_request[other] && (alloc_tenant[other] == alloc_tenant[sub]))
        begin
          ahead[sub] = ahead[sub] + 1'b1;
        end
      end
      alloc_grant[sub] = alloc_request[sub]
          && ((WIDE_W'(entries[alloc_tenant[sub]]) + WIDE_W'(ahead[sub]))
              < WIDE_W'(quota[alloc_tenant[sub]]));
    end
  end

  // Entry counts
  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      added[tenant] = '0;
      freed[tenant] = '0;
      for (int sub = 0; sub < HOT_SUBTABLES; sub++) begin
        if (event_alloc[sub] && (event_alloc_tenant[sub] == TENANT_W'(tenant))) begin
          added[tenant] = added[tenant] + 1'b1;
        end
        for (int way = 0; way < HOT_WAYS; way++) begin
          if (event_free[sub][way] && (event_free_tenant[sub][way] == TENANT_W'(tenant))) begin
            freed[tenant] = freed[tenant] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries <= '0;
      over_quota <= '0;
    end else begin
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        entries[tenant] <= entries[tenant] + HOT_QUOTA_W'(added[tenant])
            - HOT_QUOTA_W'(freed[tenant]);
        over_quota[tenant] <= (entries[tenant] > quota[tenant]);
      end
    end
  end

endmodule
