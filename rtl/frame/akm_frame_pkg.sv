// Sizes, request format and table addressing of the frame allocator
package akm_frame_pkg;
  import akm_pkg::*;

  // HBM line address {frame, line in page}
  localparam int unsigned HBM_LINE_W = FRAME_W + LINE_IN_PAGE_W;

  // Frame-table lines hold 16 entries, bitmap lines 512 bits
  localparam int unsigned ENTRY_BITS = 32;
  localparam int unsigned ENTRY_IDX_W = 4;
  localparam int unsigned TABLE_LINE_W = FRAME_W - ENTRY_IDX_W;
  localparam int unsigned BITS_PER_LINE = 512;
  localparam int unsigned BIT_IDX_W = 9;
  localparam int unsigned BITMAP_LINE_W = FRAME_W - BIT_IDX_W;
  localparam int unsigned REMAP_LINE_W = PAGE_W - ENTRY_IDX_W;
  localparam int unsigned CHUNK_W = BIT_IDX_W - ENTRY_IDX_W;

  // Memory clients
  localparam int unsigned CLIENTS = 4;
  localparam int unsigned CLIENT_W = 2;
  localparam logic [CLIENT_W-1:0] CLIENT_POOL = 2'd0;
  localparam logic [CLIENT_W-1:0] CLIENT_BITMAP = 2'd1;
  localparam logic [CLIENT_W-1:0] CLIENT_HAND = 2'd2;
  localparam logic [CLIENT_W-1:0] CLIENT_REBUILD = 2'd3;

  // Accesses in flight, one per memory line; the tag is the slot
  localparam int unsigned MEM_SLOTS = 32;
  localparam int unsigned MEM_SLOT_W = 5;
  localparam int unsigned CTX_W = 8;
  localparam int unsigned REBUILD_CTX_W = 7;
  localparam int unsigned HAND_CTX_W = 2;

  // Pool request kinds, in the context field
  localparam logic [CTX_W-1:0] POOL_TAKE = 8'd0;
  localparam logic [CTX_W-1:0] POOL_FREE = 8'd1;
  localparam logic [CTX_W-1:0] POOL_LIST = 8'd2;
  localparam logic [CTX_W-1:0] POOL_FRONTIER = 8'd3;

  // Bitmap write-combining cache
  localparam int unsigned BITMAP_ENTRIES = 8;
  localparam int unsigned BITMAP_ENTRY_W = 3;
  localparam int unsigned REPORT_DEPTH = 512;
  localparam int unsigned REPORT_ADDR_W = 9;
  localparam int unsigned REPORT_COUNT_W = 10;
  localparam int unsigned QUIET_CYCLES = 255;
  localparam int unsigned QUIET_W = 8;

  // CLOCK hand and rebuild windows of frame-table lines
  localparam int unsigned HAND_WINDOW = 4;
  localparam int unsigned HAND_WINDOW_W = 2;
  localparam int unsigned REBUILD_WINDOW = 4;
  localparam int unsigned REBUILD_WINDOW_W = 2;
  localparam int unsigned CHECK_DEPTH = 8;
  localparam int unsigned CHECK_W = 3;

  // Cycles that avail stays low after the counts change
  localparam int unsigned SETTLE_CYCLES = 7;
  localparam int unsigned SETTLE_W = 3;

  typedef struct packed {
    logic write;
    logic [HBM_LINE_W-1:0] line;
    logic [CTX_W-1:0] ctx;
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } akm_frame_req_t;

  // Line of frame f's entry in the frame table
  function automatic logic [HBM_LINE_W-1:0] table_line_of(input logic [FRAME_W-1:0] base,
                                                          input logic [TABLE_LINE_W-1:0] line);
    logic [FRAME_W-1:0] frame;
    frame = base + FRAME_W'(line[TABLE_LINE_W-1:LINE_IN_PAGE_W]);
    return {frame, line[LINE_IN_PAGE_W-1:0]};
  endfunction

  // Line of frame f's accessed bit in the bitmap
  function automatic logic [HBM_LINE_W-1:0] bitmap_line_of(input logic [FRAME_W-1:0] base,
                                                           input logic [BITMAP_LINE_W-1:0] line);
    logic [FRAME_W-1:0] frame;
    frame = base + FRAME_W'(line[BITMAP_LINE_W-1:LINE_IN_PAGE_W]);
    return {frame, line[LINE_IN_PAGE_W-1:0]};
  endfunction

  // Line of the remap entries of 16 pages
  function automatic logic [HBM_LINE_W-1:0] remap_line_of(input logic [FRAME_W-1:0] base,
                                                          input logic [REMAP_LINE_W-1:0] line);
    logic [FRAME_W-1:0] frame;
    frame = base + FRAME_W'(line[REMAP_LINE_W-1:LINE_IN_PAGE_W]);
    return {frame, line[LINE_IN_PAGE_W-1:0]};
  endfunction

  // Free entry linking to the next free frame
  function automatic logic [ENTRY_BITS-1:0] link_entry(input logic [FRAME_W-1:0] next);
    return ENTRY_BITS'(next);
  endfunction

  function automatic logic [STRB_W-1:0] entry_strobe(input logic [ENTRY_IDX_W-1:0] index);
    return STRB_W'(4'hF) << (4 * index);
  endfunction

endpackage
