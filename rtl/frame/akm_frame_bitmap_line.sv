// One line of the accessed-bitmap cache, with its sets, clears and fill merge
module akm_frame_bitmap_line
  import akm_pkg::*;
  import akm_frame_pkg::*;
(
    input logic clk,

    input logic allocate,
    input logic allocate_empty,
    input logic place,
    input logic [BITS_PER_LINE-1:0] place_bits,
    input logic direct,
    input logic [BITS_PER_LINE-1:0] direct_bits,
    input logic clear,
    input logic [CHUNK_W-1:0] clear_chunk,
    input logic [ENTRIES_PER_TABLE_LINE-1:0] clear_mask,
    input logic fill,
    input logic [BITS_PER_LINE-1:0] fill_data,
    input logic [CHUNK_W-1:0] read_chunk,

    output logic [BITS_PER_LINE-1:0] bits,
    output logic [ENTRIES_PER_TABLE_LINE-1:0] chunk_bits,
    output logic gained,
    output logic fill_new
);

  localparam int unsigned CHUNKS = BITS_PER_LINE / ENTRIES_PER_TABLE_LINE;

  logic [BITS_PER_LINE-1:0] set_bits;
  logic [BITS_PER_LINE-1:0] clear_bits;

  // Sets win over a clear in the same cycle
  always_comb begin
    set_bits = (place ? place_bits : '0) | (direct ? direct_bits : '0);
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      clear_bits[ENTRIES_PER_TABLE_LINE*chunk+:ENTRIES_PER_TABLE_LINE] =
          (clear && (clear_chunk == CHUNK_W'(chunk))) ? clear_mask : '0;
    end
  end

  assign gained   = ((set_bits & ~bits) != '0) || ((clear_bits & bits) != '0);
  assign fill_new = (bits & ~fill_data) != '0;

  always_ff @(posedge clk) begin
    if (allocate) begin
      bits <= allocate_empty ? '0 : place_bits;
    end else if (fill) begin
      bits <= bits | fill_data | set_bits;
    end else begin
      bits <= (bits & ~clear_bits) | set_bits;
    end
  end

  // Chunk read by the hand
  always_comb begin
    chunk_bits = '0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      if (read_chunk == CHUNK_W'(chunk)) begin
        chunk_bits = bits[ENTRIES_PER_TABLE_LINE*chunk+:ENTRIES_PER_TABLE_LINE];
      end
    end
  end

endmodule
