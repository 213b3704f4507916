// Round-robin pick over a wide candidate vector: the first candidate at or
// above the pointer wins, else the lowest one. The caller owns the pointer.
module akm_ingress_pick #(
    parameter int unsigned N = 32,
    localparam int unsigned INDEX_W = $clog2(N)
) (
    input  logic [      N-1:0] candidates,
    input  logic [INDEX_W-1:0] pointer,
    output logic               found,
    output logic [INDEX_W-1:0] index
);

  logic [N-1:0] upper;
  logic upper_found;
  logic [INDEX_W-1:0] upper_index;
  logic [INDEX_W-1:0] lower_index;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      upper[i] = candidates[i] && (INDEX_W'(i) >= pointer);
    end
  end

  // Lowest set bit of both vectors
  always_comb begin
    upper_found = 1'b0;
    upper_index = '0;
    lower_index = '0;
    for (int i = int'(N) - 1; i >= 0; i--) begin
      if (upper[i]) begin
        upper_found = 1'b1;
        upper_index = INDEX_W'(i);
      end
      if (candidates[i]) begin
        lower_index = INDEX_W'(i);
      end
    end
  end

  assign found = (candidates != '0);
  assign index = upper_found ? upper_index : lower_index;

endmodule
