// Checker bound to akm_ingress_regulator
module akm_ingress_regulator_chk
  import akm_pkg::*;
#(
    parameter int unsigned LEVEL_W = 24,
    parameter int unsigned FRACTION_W = 8,
    parameter int unsigned TAKE_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_TENANTS-1:0] regulated,
    input logic [NUM_TENANTS-1:0][TOKEN_W-1:0] limit,
    input logic [NUM_TENANTS-1:0][LEVEL_W-1:0] level_q,
    input logic [NUM_TENANTS-1:0][TAKE_W-1:0] taken_q,
    input logic [NUM_TENANTS-1:0][TAKE_W-1:0] granted_count,
    input logic [NUM_DEV_PORTS-1:0] request_valid,
    input logic [NUM_DEV_PORTS-1:0][TENANT_W-1:0] request_tenant,
    input logic [NUM_DEV_PORTS-1:0] holding_q,
    input logic [NUM_DEV_PORTS-1:0] passing,
    input logic [NUM_DEV_PORTS-1:0] sent
);

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    logic [TOKEN_W-1:0] whole_tokens;
    assign whole_tokens = level_q[t][LEVEL_W-1:FRACTION_W];

    // Grants never exceed the whole tokens left after last cycle's grants
    grants_backed :
    assert property (@(posedge clk) disable iff (!rst_n)
        regulated[t] |-> (TOKEN_W + 1)'(whole_tokens)
        >= (TOKEN_W + 1)'(taken_q[t]) + (TOKEN_W + 1)'(granted_count[t]))
    else
      $error(
          "%m: tenant %0d granted %0d with %0d tokens and %0d pending",
          t,
          granted_count[t],
          whole_tokens,
          taken_q[t]
      );

    level_capped :
    assert property (@(posedge clk) disable iff (!rst_n)
        regulated[t] |-> level_q[t] <= {limit[t], FRACTION_W'(0)})
    else $error("%m: tenant %0d bucket %0d over its depth %0d", t, whole_tokens, limit[t]);

    unregulated_free :
    assert property (@(posedge clk) disable iff (!rst_n) !regulated[t] |-> granted_count[t] == '0)
    else $error("%m: tenant %0d is unregulated but was charged", t);
  end

  for (genvar p = 0; p < NUM_DEV_PORTS; p++) begin : g_port
    // A request holds its token, so it never leaves the crossbar's view
    held_until_sent :
    assert property (@(posedge clk) disable iff (!rst_n) passing[p] && !sent[p] |=> passing[p])
    else $error("%m: port %0d dropped a granted request", p);

    holding_needs_request :
    assert property (@(posedge clk) disable iff (!rst_n) holding_q[p] |-> request_valid[p])
    else $error("%m: port %0d holds a token with no request", p);

    unregulated_passes :
    assert property (@(posedge clk) disable iff (!rst_n)
        request_valid[p] && !regulated[request_tenant[p]] |-> passing[p])
    else $error("%m: port %0d waits for unregulated tenant %0d", p, request_tenant[p]);
  end

endmodule

bind akm_ingress_regulator akm_ingress_regulator_chk #(
    .LEVEL_W(LEVEL_W),
    .FRACTION_W(FRACTION_W),
    .TAKE_W(TAKE_W)
) u_akm_ingress_regulator_chk (
    .clk(clk),
    .rst_n(rst_n),
    .regulated(regulated),
    .limit(limit),
    .level_q(level_q),
    .taken_q(taken_q),
    .granted_count(granted_count),
    .request_valid(request_valid),
    .request_tenant(request_tenant),
    .holding_q(holding_q),
    .passing(passing),
    .sent(sent)
);
