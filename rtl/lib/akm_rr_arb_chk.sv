// Checker bound to every akm_rr_arb.
module akm_rr_arb_chk #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [          N-1:0] req,
    input logic                   advance,
    input logic [          N-1:0] grant,
    input logic [INDEX_WIDTH-1:0] grant_idx,
    input logic                   grant_valid
);

  localparam int unsigned WAIT_WIDTH = $clog2(N + 1) + 1;
  localparam logic [WAIT_WIDTH-1:0] WAIT_LIMIT = WAIT_WIDTH'(N);

  // Grant shape
  grant_onehot0 :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("%m: grant %b is not one-hot", grant);

  grant_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("%m: grant %b without request %b", grant, req);

  grant_valid_iff_request :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (req != '0))
  else $error("%m: grant_valid disagrees with req");

  grant_idx_matches :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_idx])
  else $error("%m: grant_idx %0d does not match grant %b", grant_idx, grant);

  // Starvation bound
  // Each requester counts the grants taken by others while it keeps asking.
  // A round robin lets at most N-1 others go first, so the count must stay
  // below N. This form avoids [->N], which Verilator accepts without checking.
  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [WAIT_WIDTH-1:0] others_served;

    always_ff @(posedge clk) begin
      if (!rst_n || !req[i]) begin
        others_served <= '0;
      end else if (advance && grant_valid) begin
        others_served <= grant[i] ? '0 : others_served + 1'b1;
      end
    end

    no_starvation :
    assert property (@(posedge clk) disable iff (!rst_n) others_served < WAIT_LIMIT)
    else $error("%m: requester %0d passed over %0d times", i, others_served);
  end

endmodule

bind akm_rr_arb akm_rr_arb_chk #(
    .N(N)
) u_akm_rr_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .advance(advance),
    .grant(grant),
    .grant_idx(grant_idx),
    .grant_valid(grant_valid)
);
