// Sizes and records shared by the lanes and the remap cache

package akm_lane_pkg;
  import akm_pkg::*;

  // Remap table lines
  localparam int unsigned ENTRY_BITS = 32;
  localparam int unsigned ENTRY_IDX_W = $clog2(ENTRIES_PER_TABLE_LINE);
  localparam int unsigned TABLE_LINE_W = PAGE_W - ENTRY_IDX_W;

  // The reserved top bits of an entry are never stored on chip
  localparam int unsigned ENTRY_KEPT_W = FRAME_W + 2 + TENANT_W;

  // Remap cache sub-banks
  localparam int unsigned REMAP_PAGE_TAG_W = PAGE_W - REMAP_SET_W - REMAP_SUB_W;
  localparam int unsigned REMAP_WAY_W = $clog2(REMAP_WAYS);
  localparam int unsigned REMAP_MISS_DEPTH = 4;
  localparam int unsigned REMAP_LANE_FIFO_DEPTH = 2;

  // Lookups each lane may have open in the remap unit, one per tag value
  localparam int unsigned REMAP_LANE_SLOTS = 1 << REMAP_TAG_W;

  // Walker
  localparam int unsigned WALKS = 32;
  localparam int unsigned WALK_W = $clog2(WALKS);

  // Lane translation and pending requests
  localparam int unsigned TLB_W = $clog2(TLB_ENTRIES);
  localparam int unsigned LANE_LOOKUPS = 8;
  localparam int unsigned LANE_LOOKUP_W = $clog2(LANE_LOOKUPS);
  localparam int unsigned LANE_PENDING = 8;
  localparam int unsigned LANE_PENDING_W = $clog2(LANE_PENDING);
  localparam int unsigned LANE_REFS_W = $clog2(LANE_PENDING + 2);
  localparam int unsigned LANE_SHARE_W = $clog2(LANE_PENDING + 1);

  // Most pending requests and lookups one tenant may hold, so that the rest
  // are always free for other tenants
  localparam int unsigned LANE_TENANT_PENDING = LANE_PENDING - 2;
  localparam int unsigned LANE_TENANT_LOOKUPS = LANE_LOOKUPS - 2;
  localparam int unsigned TLB_TENANT_ENTRIES = TLB_ENTRIES - 4;
  localparam int unsigned LANE_OUT_DEPTH = 3;
  // Share wait queue: the bank's four-entry lane queue plus the write-back
  // it is reading can all be of a tenant that turned busy after they left
  localparam int unsigned LANE_ASIDE = 4;

  // Parked writes, and every write between the bank and the route stage
  localparam int unsigned LANE_PARK = 8;
  localparam int unsigned LANE_PARK_W = $clog2(LANE_PARK);
  localparam int unsigned PARK_COUNT_W = $clog2(LANE_PARK + 1);

  // Writes out at memory are told apart by the low bits of their bank tag,
  // which number the bank's write-back buffer entries
  localparam int unsigned LANE_WRITES = WBB_ENTRIES;
  localparam int unsigned LANE_WRITE_W = WBB_W;

  // Memory accesses of one lane in flight, two for a write to both places
  localparam int unsigned LANE_FLIGHT_W = LANE_TAG_W + 1;

  typedef logic [ENTRY_KEPT_W-1:0] akm_entry_kept_t;

  // A lookup on its way through the remap unit
  typedef struct packed {
    logic [BANK_W-1:0] lane;
    logic [REMAP_TAG_W-1:0] tag;
    logic [PAGE_W-1:0] page;
  } akm_remap_lookup_t;

  // One way of a remap cache set
  typedef struct packed {
    logic [REMAP_PAGE_TAG_W-1:0] tag;
    akm_entry_kept_t entry;
  } akm_remap_way_t;

  // Waiter slot of a lane lookup
  typedef enum logic [1:0] {
    SLOT_IDLE  = 2'd0,
    SLOT_PIPE  = 2'd1,
    SLOT_WAIT  = 2'd2,
    SLOT_READY = 2'd3
  } akm_slot_state_e;

  // Walk of one table line
  typedef enum logic [1:0] {
    WALK_IDLE = 2'd0,
    WALK_SEND = 2'd1,
    WALK_BUSY = 2'd2
  } akm_walk_state_e;

  // Lane lookup of one page
  typedef enum logic [1:0] {
    LOOKUP_IDLE = 2'd0,
    LOOKUP_SEND = 2'd1,
    LOOKUP_WAIT = 2'd2,
    LOOKUP_DONE = 2'd3
  } akm_lookup_state_e;

  // Parked write
  typedef enum logic [1:0] {
    PARK_FREE  = 2'd0,
    PARK_WAIT  = 2'd1,
    PARK_READY = 2'd2
  } akm_park_state_e;

  // Answer waiting in a lane for a free response cycle: a failed request or
  // a bias-only read
  typedef struct packed {
    logic write;
    logic failed;
    logic [LANE_TAG_W-1:0] tag;
    logic bias_dev;
    logic tracked;
    logic [MIG_SLOT_W-1:0] slot;
    logic [LINE_IN_PAGE_W-1:0] line_in_page;
  } akm_lane_err_t;

  function automatic logic [REMAP_SET_W-1:0] remap_set_of(input logic [PAGE_W-1:0] page);
    return page[REMAP_SET_W+1:2];
  endfunction

  function automatic logic [REMAP_PAGE_TAG_W-1:0] remap_tag_of(input logic [PAGE_W-1:0] page);
    return page[PAGE_W-1:REMAP_SET_W+2];
  endfunction

  function automatic logic [TABLE_LINE_W-1:0] table_line_of(input logic [PAGE_W-1:0] page);
    return page[PAGE_W-1:ENTRY_IDX_W];
  endfunction

  function automatic logic [LANE_WRITE_W-1:0] write_index_of(input logic [LANE_TAG_W-1:0] tag);
    return tag[LANE_WRITE_W-1:0];
  endfunction

  function automatic akm_entry_kept_t entry_kept(input akm_remap_entry_t entry);
    return entry[ENTRY_KEPT_W-1:0];
  endfunction

  function automatic akm_remap_entry_t entry_full(input akm_entry_kept_t kept);
    return akm_remap_entry_t'({{(ENTRY_BITS - ENTRY_KEPT_W) {1'b0}}, kept});
  endfunction

endpackage
