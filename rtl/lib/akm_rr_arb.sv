// Round-robin arbiter for one to eight requesters.
// The grant goes to the first requester at or above the priority pointer,
// wrapping to the lowest index. The pointer moves past the winner only in a
// cycle with advance high, so a grant that is not taken stays put.
module akm_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [          N-1:0] req,
    input  logic                   advance,
    output logic [          N-1:0] grant,
    output logic [INDEX_WIDTH-1:0] grant_idx,
    output logic                   grant_valid
);

  localparam logic [INDEX_WIDTH-1:0] LAST_INDEX = INDEX_WIDTH'(N - 1);

  logic [INDEX_WIDTH-1:0] pointer;
  logic [N-1:0] upper_mask;
  logic [N-1:0] upper_req;
  logic upper_found;
  logic lower_found;
  logic [INDEX_WIDTH-1:0] upper_idx;
  logic [INDEX_WIDTH-1:0] lower_idx;

  // Requesters at or above the pointer
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      upper_mask[i] = (INDEX_WIDTH'(i) >= pointer);
    end
  end

  assign upper_req = req & upper_mask;

  // Lowest set bit, searched from the top so the last hit wins
  always_comb begin
    upper_found = 1'b0;
    lower_found = 1'b0;
    upper_idx   = '0;
    lower_idx   = '0;
    for (int i = int'(N) - 1; i >= 0; i--) begin
      if (upper_req[i]) begin
        upper_found = 1'b1;
        upper_idx   = INDEX_WIDTH'(i);
      end
      if (req[i]) begin
        lower_found = 1'b1;
        lower_idx   = INDEX_WIDTH'(i);
      end
    end
  end

  assign grant_valid = lower_found;
  assign grant_idx   = upper_found ? upper_idx : lower_idx;

  always_comb begin
    grant = '0;
    grant[grant_idx] = grant_valid;
  end

  // Priority pointer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (advance && grant_valid) begin
      pointer <= (grant_idx == LAST_INDEX) ? '0 : grant_idx + 1'b1;
    end
  end

endmodule
