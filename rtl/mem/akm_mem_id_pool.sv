// Pool of access IDs for one channel of a memory port.
// IDs never used since reset come from a counter and returned IDs from a
// FIFO, so the pool is full right after reset without a sweep.
module akm_mem_id_pool #(
    parameter int unsigned ENTRIES = 128,
    localparam int unsigned ID_W = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input  logic            clk,
    input  logic            rst_n,
    output logic            available,
    input  logic            take,
    output logic [ID_W-1:0] id,
    input  logic            release_valid,
    input  logic [ID_W-1:0] release_id
);

  logic [COUNT_W-1:0] fresh_count;
  logic fresh_left;
  logic returned_valid;
  logic returned_ready;
  logic [ID_W-1:0] returned_id;
  logic [COUNT_W-1:0] returned_count;
  logic unused_returned;

  assign fresh_left = (fresh_count != COUNT_W'(ENTRIES));
  assign available = fresh_left || returned_valid;
  assign id = fresh_left ? fresh_count[ID_W-1:0] : returned_id;
  assign unused_returned = ^{returned_ready, returned_count};

  // Never-used IDs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_count <= '0;
    end else if (take && fresh_left) begin
      fresh_count <= fresh_count + 1'b1;
    end
  end

  // Returned IDs, at most ENTRIES of them
  akm_fifo #(
      .WIDTH(ID_W),
      .DEPTH(ENTRIES)
  ) u_returned (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(release_valid),
      .push_ready(returned_ready),
      .push_data(release_id),
      .pop_valid(returned_valid),
      .pop_ready(take && !fresh_left),
      .pop_data(returned_id),
      .count(returned_count)
  );

endmodule
