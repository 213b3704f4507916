// Slot states and memory tags of the migration engine
package akm_mig_pkg;
  import akm_pkg::*;

  // Slots 0 to 6 promote, slot 7 demotes, and slot 8 (akm_mig_flip) flips
  localparam int unsigned OPS = MIG_FLIP_SLOT;
  localparam int unsigned PROMOTE_SLOTS = MIG_DEMOTE_SLOT;
  localparam int unsigned COPY_SLOT_W = $clog2(OPS);
  localparam int unsigned BUFFER_W = $clog2(MIG_COPY_BUFFERS);
  localparam int unsigned TENANT_CAP = 4;
  localparam int unsigned RICH_TOKENS = 2 * LINES_PER_PAGE;

  // Pending flips: one per tenant, then control's
  localparam int unsigned FLIP_PENDING = NUM_TENANTS + 1;
  localparam int unsigned FLIP_CONTROL = NUM_TENANTS;
  localparam int unsigned FLIP_PENDING_W = $clog2(FLIP_PENDING);
  localparam int unsigned PAGE_TOKENS = LINES_PER_PAGE;
  localparam int unsigned TABLE_LINE_W = PAGE_W - $clog2(ENTRIES_PER_TABLE_LINE);

  // Copy reads and writes in flight per slot: every buffer and every line
  localparam int unsigned OUTSTANDING_W = $clog2(MIG_COPY_BUFFERS + LINES_PER_PAGE + 1);

  // Memory tag: a copy slot on top, then the line for a write, or a kind bit
  // and the buffer for a read. The flip slot has no number in the tag. Its
  // table read is the table code with the low bit set, which is free because
  // only one table read is ever in flight.
  localparam int unsigned TAG_SLOT_LSB = MEM_TAG_W - COPY_SLOT_W;
  localparam int unsigned TAG_TABLE_BIT = TAG_SLOT_LSB - 1;
  localparam int unsigned TAG_BUFFER_LSB = 1;
  localparam int unsigned TAG_FLIP_BIT = 0;

  typedef enum logic [3:0] {
    SLOT_IDLE = 4'd0,
    SLOT_CHECK = 4'd1,
    SLOT_READ = 4'd2,
    SLOT_TAKE = 4'd3,
    SLOT_TAKE_WAIT = 4'd4,
    SLOT_COPY = 4'd5,
    SLOT_COMMIT = 4'd6,
    SLOT_COMMIT_WAIT = 4'd7,
    SLOT_SHOOT = 4'd8,
    SLOT_DROP = 4'd9,
    SLOT_ABORT = 4'd10,
    SLOT_DRAIN_WAIT = 4'd11,
    SLOT_DRAINING = 4'd12,
    SLOT_FREE = 4'd13
  } akm_mig_state_e;

  typedef enum logic [3:0] {
    FLIP_IDLE = 4'd0,
    FLIP_READ = 4'd1,
    FLIP_DRAIN = 4'd2,
    FLIP_DRAINING = 4'd3,
    FLIP_COMMIT = 4'd4,
    FLIP_COMMIT_WAIT = 4'd5,
    FLIP_SHOOT = 4'd6,
    FLIP_FAULT = 4'd7,
    FLIP_REDRAIN = 4'd8,
    FLIP_REDRAINING = 4'd9,
    FLIP_END = 4'd10
  } akm_flip_state_e;

  // What a slot leaving through SLOT_DROP still owes
  typedef struct packed {
    logic report;
    logic count;
    logic refund;
  } akm_mig_drop_t;

  // The low page bits pick the entry within the line
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [TABLE_LINE_W-1:0] table_line_of(input logic [PAGE_W-1:0] page);
    return page[PAGE_W-1-:TABLE_LINE_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Slot of a table read's tag
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [MIG_SLOT_W-1:0] table_tag_slot(input logic [MEM_TAG_W-1:0] tag);
    return tag[TAG_FLIP_BIT] ? MIG_SLOT_W'(MIG_FLIP_SLOT) :
        MIG_SLOT_W'(tag[MEM_TAG_W-1:TAG_SLOT_LSB]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Fixed priority over the slots' requests, lowest slot first
  function automatic logic [MIG_SLOT_W-1:0] first_slot(input logic [MIG_SLOTS-1:0] request);
    logic [MIG_SLOT_W-1:0] index;
    index = '0;
    for (int slot = int'(MIG_SLOTS) - 1; slot >= 0; slot--) begin
      if (request[slot]) begin
        index = MIG_SLOT_W'(slot);
      end
    end
    return index;
  endfunction

endpackage
