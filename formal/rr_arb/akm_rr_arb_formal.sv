// Formal harness for akm_rr_arb: grant shape and the wait bound.
module akm_rr_arb_formal #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance
);

  localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WAIT_WIDTH = $clog2(N + 1) + 1;
  localparam logic [WAIT_WIDTH-1:0] WAIT_LIMIT = WAIT_WIDTH'(N);

  logic [N-1:0] grant;
  logic [INDEX_WIDTH-1:0] grant_idx;
  logic grant_valid;

  akm_rr_arb #(
      .N(N)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .advance(advance),
      .grant(grant),
      .grant_idx(grant_idx),
      .grant_valid(grant_valid)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Grant shape
  always_comb begin
    if (rst_n) begin
      grant_onehot0 : assert ((grant & (grant - 1'b1)) == '0);
      grant_to_requester : assert ((grant & ~req) == '0);
      grant_valid_iff_request : assert (grant_valid == (req != '0));
      grant_idx_matches : assert (!grant_valid || grant[grant_idx]);
    end
  end

  // Wait bound
  // A requester that keeps asking counts the grants taken by others. It must
  // win before N of them have gone, so it is served within N advances.
  logic [INDEX_WIDTH-1:0] pointer;

  assign pointer = u_arb.pointer;

  always_comb begin
    if (rst_n) begin
      pointer_in_range : assert (32'(pointer) < N);
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [ WAIT_WIDTH-1:0] others_served;
    logic [INDEX_WIDTH-1:0] distance;

    always_ff @(posedge clk) begin
      if (!rst_n || !req[i]) begin
        others_served <= '0;
      end else if (advance && grant_valid) begin
        others_served <= grant[i] ? '0 : others_served + 1'b1;
      end
    end

    // Places between the pointer and this requester, used only to make the
    // bound inductive
    assign distance = (INDEX_WIDTH'(i) >= pointer) ? INDEX_WIDTH'(i) - pointer
        : INDEX_WIDTH'(i) + INDEX_WIDTH'(N) - pointer;

    always_comb begin
      if (rst_n) begin
        no_starvation : assert (others_served < WAIT_LIMIT);
        wait_and_distance : assert (32'(others_served) + 32'(distance) < N);
      end
    end
  end

endmodule
