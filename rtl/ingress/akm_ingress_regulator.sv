// Ingress token buckets, one per tenant, shared by the four device ports.
// A line request waits in its port's request register until its tenant's
// bucket grants it a token. Ports asking for one tenant are served in
// round-robin order, as many per cycle as the bucket holds, and a granted
// request keeps its token and stays valid toward the crossbar until taken.
module akm_ingress_regulator
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    akm_cfg_if.unit cfg,
    akm_line_req_if.dst port_in[NUM_DEV_PORTS],
    akm_line_req_if.src port_out[NUM_DEV_PORTS]
);

  // Bucket levels count 1/256 tokens, so RATE is added once per cycle
  localparam int unsigned FRACTION_W = 8;
  localparam int unsigned LEVEL_W = TOKEN_W + FRACTION_W;
  localparam logic [TOKEN_W-1:0] MIN_DEPTH = TOKEN_W'(64);
  localparam int unsigned TAKE_W = $clog2(NUM_DEV_PORTS + 1);
  localparam int unsigned PORT_W = $clog2(NUM_DEV_PORTS);

  // Token counts compared against the level never exceed 2 * NUM_DEV_PORTS
  localparam int unsigned SMALL_W = $clog2(2 * NUM_DEV_PORTS + 1);

  // Configuration copies
  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] rate_q;
  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] depth_q;
  logic [NUM_TENANTS-1:0] refill;
  logic [NUM_TENANTS-1:0] regulated;
  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] limit;
  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] new_limit;

  // Buckets
  logic [NUM_TENANTS-1:0][LEVEL_W-1:0] level_q;
  logic [NUM_TENANTS-1:0][TAKE_W-1:0] taken_q;
  logic [NUM_TENANTS-1:0][NUM_DEV_PORTS:0] enough;
  logic [NUM_TENANTS-1:0][TAKE_W-1:0] granted_count;
  logic [NUM_TENANTS-1:0][PORT_W-1:0] pointer_q;

  // Ports
  logic [NUM_DEV_PORTS-1:0] request_valid;
  logic [NUM_DEV_PORTS-1:0][TENANT_W-1:0] request_tenant;
  logic [NUM_DEV_PORTS-1:0] holding_q;
  logic [NUM_DEV_PORTS-1:0] asking;
  logic [NUM_DEV_PORTS-1:0] port_regulated;
  logic [NUM_DEV_PORTS-1:0][TAKE_W-1:0] rank;
  logic [NUM_DEV_PORTS-1:0] granted;
  logic [NUM_DEV_PORTS-1:0] first_denied;
  logic [NUM_DEV_PORTS-1:0] passing;
  logic [NUM_DEV_PORTS-1:0] sent;

  for (genvar p = 0; p < NUM_DEV_PORTS; p++) begin : g_port
    assign request_valid[p] = port_in[p].valid;
    assign request_tenant[p] = port_in[p].req.tenant;
    assign port_out[p].valid = passing[p];
    assign port_out[p].req = port_in[p].req;
    assign port_in[p].ready = port_out[p].ready && (holding_q[p] || granted[p]);
    assign sent[p] = passing[p] && port_out[p].ready;
  end

  // Tenant state
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    logic [TOKEN_W-1:0] level_tokens;
    logic [  LEVEL_W:0] sum;

    assign refill[t] = cfg.cfg.ingress_rate[t].refill;
    assign regulated[t] = (rate_q[t] != '0);
    assign limit[t] = (depth_q[t] < MIN_DEPTH) ? MIN_DEPTH : depth_q[t];
    assign new_limit[t] = (cfg.cfg.ingress_depth[t] < MIN_DEPTH) ? MIN_DEPTH
        : cfg.cfg.ingress_depth[t];

    // Whole tokens left after last cycle's grants, compared with 0 to 4
    assign level_tokens = level_q[t][LEVEL_W-1:FRACTION_W];
    assign enough[t][0] = 1'b1;
    for (genvar count = 1; count <= NUM_DEV_PORTS; count++) begin : g_enough
      logic [SMALL_W-1:0] need;
      assign need = SMALL_W'(taken_q[t]) + SMALL_W'(count);
      assign enough[t][count] = (level_tokens[TOKEN_W-1:SMALL_W] != '0)
          || (level_tokens[SMALL_W-1:0] >= need);
    end

    // Last cycle's grants leave, then the refill lands, capped at the depth
    assign sum = (LEVEL_W + 1)'(level_q[t]) - (LEVEL_W + 1)'({taken_q[t], FRACTION_W'(0)})
        + (LEVEL_W + 1)'(rate_q[t]);

    // Buckets start full after reset and after every write of their rate or
    // depth. This cycle's grants were made under the old copy and are
    // charged to the full bucket.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rate_q[t]  <= cfg.cfg.ingress_rate[t].rate;
        depth_q[t] <= cfg.cfg.ingress_depth[t];
        level_q[t] <= {new_limit[t], FRACTION_W'(0)};
        taken_q[t] <= '0;
      end else if (refill[t]) begin
        rate_q[t]  <= cfg.cfg.ingress_rate[t].rate;
        depth_q[t] <= cfg.cfg.ingress_depth[t];
        level_q[t] <= {new_limit[t], FRACTION_W'(0)};
        taken_q[t] <= granted_count[t];
      end else if (regulated[t]) begin
        level_q[t] <= (sum[LEVEL_W:FRACTION_W] >= (TOKEN_W + 1)'(limit[t]))
            ? {limit[t], FRACTION_W'(0)} : sum[LEVEL_W-1:0];
        taken_q[t] <= granted_count[t];
      end
    end
  end

  // Grants. A port's rank counts the ports asking for its tenant that come
  // before it from the tenant's pointer, and rank r is granted when the
  // bucket holds r + 1 tokens.
  always_comb begin
    for (int unsigned p = 0; p < NUM_DEV_PORTS; p++) begin
      asking[p] = request_valid[p] && !holding_q[p];
      port_regulated[p] = regulated[request_tenant[p]];
    end

    for (int unsigned p = 0; p < NUM_DEV_PORTS; p++) begin
      logic [PORT_W-1:0] position;
      position = PORT_W'(p) - pointer_q[request_tenant[p]];
      rank[p]  = '0;
      for (int unsigned q = 0; q < NUM_DEV_PORTS; q++) begin
        logic [PORT_W-1:0] other_position;
        other_position = PORT_W'(q) - pointer_q[request_tenant[p]];
        if (q != p && asking[q] && port_regulated[q] && request_tenant[q] == request_tenant[p]
            && other_position < position) begin
          rank[p] = rank[p] + 1'b1;
        end
      end
    end

    for (int unsigned p = 0; p < NUM_DEV_PORTS; p++) begin
      logic rank_fits;
      logic previous_fits;
      rank_fits = enough[request_tenant[p]][rank[p]+1];
      previous_fits = enough[request_tenant[p]][rank[p]];
      granted[p] = rst_n && asking[p] && (!port_regulated[p] || rank_fits);
      first_denied[p] = asking[p] && port_regulated[p] && !rank_fits && previous_fits;
      passing[p] = request_valid[p] && (holding_q[p] || granted[p]);
    end

    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      granted_count[t] = '0;
      for (int unsigned p = 0; p < NUM_DEV_PORTS; p++) begin
        if (granted[p] && port_regulated[p] && request_tenant[p] == TENANT_W'(t)) begin
          granted_count[t] = granted_count[t] + 1'b1;
        end
      end
    end
  end

  // A denied port goes first for its tenant next time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_DEV_PORTS; p++) begin
        if (first_denied[p]) begin
          pointer_q[request_tenant[p]] <= PORT_W'(p);
        end
      end
    end
  end

  // A granted request keeps its token until the crossbar takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holding_q <= '0;
    end else begin
      holding_q <= passing & ~sent;
    end
  end

endmodule
