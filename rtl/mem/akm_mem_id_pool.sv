// Pool of access IDs for one channel of a memory port.
// Free IDs are kept as a bitmap, and the lowest free one is found a cycle
// ahead and held in an offer register, so the pool answers a take from flops.
// After reset ID 0 is on offer and every other ID is free, with no sweep.
module akm_mem_id_pool #(
    parameter int unsigned ENTRIES = 128,
    localparam int unsigned ID_W = $clog2(ENTRIES)
) (
    input  logic            clk,
    input  logic            rst_n,
    output logic            available,
    input  logic            take,
    output logic [ID_W-1:0] id,
    input  logic            release_valid,
    input  logic [ID_W-1:0] release_id
);

  logic [ENTRIES-1:0] free;
  logic offer_valid;
  logic [ID_W-1:0] offer_id;
  logic refill;
  logic candidate_valid;
  logic [ID_W-1:0] candidate_id;

  assign available = offer_valid;
  assign id = offer_id;
  assign refill = take || !offer_valid;

  // Lowest free ID, searched from the top so the last hit wins
  always_comb begin
    candidate_valid = 1'b0;
    candidate_id = '0;
    for (int i = int'(ENTRIES) - 1; i >= 0; i--) begin
      if (free[i]) begin
        candidate_valid = 1'b1;
        candidate_id = ID_W'(i);
      end
    end
  end

  // A released ID goes straight on offer when the bitmap had nothing to
  // give, so the pool is never empty while an ID is free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free <= {{(ENTRIES - 1) {1'b1}}, 1'b0};
      offer_valid <= 1'b1;
      offer_id <= '0;
    end else begin
      if (refill) begin
        if (candidate_valid) begin
          offer_valid <= 1'b1;
          offer_id <= candidate_id;
          free[candidate_id] <= 1'b0;
        end else begin
          offer_valid <= release_valid;
          offer_id <= release_id;
        end
      end
      if (release_valid && !(refill && !candidate_valid)) begin
        free[release_id] <= 1'b1;
      end
    end
  end

endmodule
