// Candidate queue: a four-deep queue per tenant, written by the four
// sub-tables and popped by the migration engine.
// A sub-table asks in its decide stage and pushes one cycle later. The answer
// counts the queued candidates, the pushes of the cycle before and the
// requests of lower sub-tables in this cycle, and a pop frees its place from
// the next cycle on. Pushes of one cycle enter in sub-table order.
module akm_hot_cand
  import akm_pkg::*;
  import akm_hot_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [HOT_SUBTABLES-1:0]               request,
    input  logic [HOT_SUBTABLES-1:0][TENANT_W-1:0] request_tenant,
    output logic [HOT_SUBTABLES-1:0]               accept,

    input logic [HOT_SUBTABLES-1:0]               push,
    input logic [HOT_SUBTABLES-1:0][TENANT_W-1:0] push_tenant,
    input logic [HOT_SUBTABLES-1:0][  PAGE_W-1:0] push_page,

    input logic                pop_valid,
    input logic [TENANT_W-1:0] pop_tenant,

    output logic [NUM_TENANTS-1:0]                                  head_valid,
    output logic [NUM_TENANTS-1:0][                     PAGE_W-1:0] head_page,
    output logic [NUM_TENANTS-1:0][$clog2(CANDIDATES_PER_TENANT):0] depth
);

  localparam int unsigned SLOT_W = $clog2(CANDIDATES_PER_TENANT);
  localparam int unsigned DEPTH_W = SLOT_W + 1;
  localparam int unsigned AHEAD_W = $clog2(2 * HOT_SUBTABLES);
  localparam int unsigned WIDE_W = AHEAD_W + 1;

  logic [NUM_TENANTS-1:0][CANDIDATES_PER_TENANT-1:0][PAGE_W-1:0] slot_page;
  logic [NUM_TENANTS-1:0][SLOT_W-1:0] read_slot;
  logic [NUM_TENANTS-1:0][SLOT_W-1:0] write_slot;

  logic [HOT_SUBTABLES-1:0][AHEAD_W-1:0] ahead;
  logic [HOT_SUBTABLES-1:0][SLOT_W-1:0] push_rank;
  logic [NUM_TENANTS-1:0][DEPTH_W-1:0] pushed;
  logic [NUM_TENANTS-1:0] popped;

  // Answers
  always_comb begin
    for (int sub = 0; sub < HOT_SUBTABLES; sub++) begin
      ahead[sub] = '0;
      for (int other = 0; other < HOT_SUBTABLES; other++) begin
        if (push[other] && (push_tenant[other] == request_tenant[sub])) begin
          ahead[sub] = ahead[sub] + 1'b1;
        end
        if ((other < sub) && request[other] && (request_tenant[other] == request_tenant[sub])) begin
          ahead[sub] = ahead[sub] + 1'b1;
        end
      end
      accept[sub] = request[sub] && ((WIDE_W'(depth[request_tenant[sub]]) + WIDE_W'(ahead[sub]))
          < WIDE_W'(CANDIDATES_PER_TENANT));
    end
  end

  // Pushes of one cycle, in sub-table order
  always_comb begin
    for (int sub = 0; sub < HOT_SUBTABLES; sub++) begin
      push_rank[sub] = '0;
      for (int other = 0; other < sub; other++) begin
        if (push[other] && (push_tenant[other] == push_tenant[sub])) begin
          push_rank[sub] = push_rank[sub] + 1'b1;
        end
      end
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      pushed[tenant] = '0;
      for (int sub = 0; sub < HOT_SUBTABLES; sub++) begin
        if (push[sub] && (push_tenant[sub] == TENANT_W'(tenant))) begin
          pushed[tenant] = pushed[tenant] + 1'b1;
        end
      end
      popped[tenant] = pop_valid && (pop_tenant == TENANT_W'(tenant)) && head_valid[tenant];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_slot <= '0;
      write_slot <= '0;
      depth <= '0;
    end else begin
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        write_slot[tenant] <= write_slot[tenant] + SLOT_W'(pushed[tenant]);
        read_slot[tenant] <= read_slot[tenant] + SLOT_W'(popped[tenant]);
        depth[tenant] <= depth[tenant] + pushed[tenant] - DEPTH_W'(popped[tenant]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int sub = 0; sub < HOT_SUBTABLES; sub++) begin
      if (push[sub]) begin
        slot_page[push_tenant[sub]][SLOT_W'(write_slot[push_tenant[sub]] + push_rank[sub])] <=
            push_page[sub];
      end
    end
  end

  // Heads
  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      head_valid[tenant] = (depth[tenant] != '0);
      head_page[tenant]  = slot_page[tenant][read_slot[tenant]];
    end
  end

endmodule
