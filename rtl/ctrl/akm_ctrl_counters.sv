// Per-tenant hit and miss counters, 32 bits, wrapping.
// Up to one event per bank per cycle is summed per tenant first, then added
// to the low half of the counter; its carry reaches the high half a cycle
// later, so no add is wider than 17 bits. Reads see the high half with a
// pending carry already folded in.
module akm_ctrl_counters
  import akm_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [ NUM_BANKS-1:0]               hit,
    input  logic [ NUM_BANKS-1:0]               miss,
    input  logic [ NUM_BANKS-1:0][TENANT_W-1:0] tenant,
    input  logic                                write_valid,
    input  logic                                write_miss,
    input  logic [  TENANT_W-1:0]               write_tenant,
    input  logic [APB_DATA_W-1:0]               write_value,
    input  logic [  TENANT_W-1:0]               read_tenant,
    output logic [APB_DATA_W-1:0]               hits_value,
    output logic [APB_DATA_W-1:0]               misses_value
);

  localparam int unsigned HALF_W = APB_DATA_W / 2;
  localparam int unsigned DELTA_W = $clog2(NUM_BANKS + 1);
  localparam int unsigned KINDS = 2;

  // Index 0 counts hits, index 1 misses
  logic [KINDS-1:0][NUM_TENANTS-1:0][DELTA_W-1:0] delta_q;
  logic [KINDS-1:0][NUM_TENANTS-1:0][HALF_W-1:0] low;
  logic [KINDS-1:0][NUM_TENANTS-1:0][HALF_W-1:0] high;
  logic [KINDS-1:0][NUM_TENANTS-1:0] carry_q;
  logic [KINDS-1:0][NUM_TENANTS-1:0][HALF_W-1:0] high_folded;
  logic [KINDS-1:0][NUM_TENANTS-1:0][APB_DATA_W-1:0] count;

  // The carry is folded in ahead of the read select, as in the tiering
  // counters, to keep the add off the APB address path
  for (genvar k = 0; k < KINDS; k++) begin : g_kind
    for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_fold
      assign high_folded[k][t] = high[k][t] + HALF_W'(carry_q[k][t]);
      assign count[k][t] = {high_folded[k][t], low[k][t]};
    end
  end

  // Events per tenant this cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delta_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
        logic [DELTA_W-1:0] hits;
        logic [DELTA_W-1:0] misses;
        hits   = '0;
        misses = '0;
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          if (tenant[b] == TENANT_W'(t)) begin
            hits   = hits + DELTA_W'(hit[b]);
            misses = misses + DELTA_W'(miss[b]);
          end
        end
        delta_q[0][t] <= hits;
        delta_q[1][t] <= misses;
      end
    end
  end

  // A write replaces the count, and events in flight land on top of it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low <= '0;
      high <= '0;
      carry_q <= '0;
    end else begin
      for (int unsigned k = 0; k < KINDS; k++) begin
        for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
          logic written;
          logic [HALF_W:0] low_sum;
          written = write_valid && (write_miss == (k == 1)) && (write_tenant == TENANT_W'(t));
          low_sum = {1'b0, written ? write_value[HALF_W-1:0] : low[k][t]}
              + (HALF_W + 1)'(delta_q[k][t]);
          low[k][t] <= low_sum[HALF_W-1:0];
          carry_q[k][t] <= low_sum[HALF_W];
          high[k][t] <= written ? write_value[APB_DATA_W-1:HALF_W] : high_folded[k][t];
        end
      end
    end
  end

  // Read ports
  assign hits_value   = count[0][read_tenant];
  assign misses_value = count[1][read_tenant];

endmodule
