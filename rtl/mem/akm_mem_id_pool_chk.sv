// Checker bound to every akm_mem_id_pool.
module akm_mem_id_pool_chk #(
    parameter int unsigned ENTRIES = 128,
    localparam int unsigned ID_W = $clog2(ENTRIES)
) (
    input logic            clk,
    input logic            rst_n,
    input logic            available,
    input logic            take,
    input logic [ID_W-1:0] id,
    input logic            release_valid,
    input logic [ID_W-1:0] release_id
);

  logic [ENTRIES-1:0] taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
    end else begin
      if (release_valid) begin
        taken[release_id] <= 1'b0;
      end
      if (take) begin
        taken[id] <= 1'b1;
      end
    end
  end

  take_when_available :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> available)
  else $error("%m: ID taken from an empty pool");

  take_free_id :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !taken[id])
  else $error("%m: ID %0d handed out twice", id);

  release_taken_id :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> taken[release_id])
  else $error("%m: ID %0d released while free", release_id);

  available_iff_free :
  assert property (@(posedge clk) disable iff (!rst_n) available == !(&taken))
  else $error("%m: available disagrees with the IDs in use");

endmodule

bind akm_mem_id_pool akm_mem_id_pool_chk #(
    .ENTRIES(ENTRIES)
) u_akm_mem_id_pool_chk (
    .clk(clk),
    .rst_n(rst_n),
    .available(available),
    .take(take),
    .id(id),
    .release_valid(release_valid),
    .release_id(release_id)
);
