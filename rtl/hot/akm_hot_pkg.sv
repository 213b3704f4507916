// Hotness tracker types and sizes
package akm_hot_pkg;
  import akm_pkg::*;

  // A lint of the top reads this package before the top instantiates the
  // tracker, and then sees these sizes unused
  // verilator lint_off UNUSEDPARAM
  localparam int unsigned HOT_TAG_W = PAGE_W - HOT_SET_W - HOT_SUB_W;
  localparam int unsigned HOT_WAY_W = $clog2(HOT_WAYS);
  localparam int unsigned HOT_SUM_W = HOT_COUNT_W + 2;

  // Input queues of each sub-table
  localparam int unsigned HOT_LANE_QUEUE_DEPTH = 4;
  localparam int unsigned HOT_DROP_QUEUE_DEPTH = 16;

  // A merge buffer lets its page go after this many cycles without a report
  localparam int unsigned HOT_MERGE_IDLE = 4;
  localparam int unsigned HOT_IDLE_W = 2;

  // The sweep takes one table slot in this many cycles
  localparam int unsigned HOT_SWEEP_PERIOD = 8;
  localparam int unsigned HOT_PHASE_W = $clog2(HOT_SWEEP_PERIOD);

  // Event counts waiting for the control counters
  localparam int unsigned HOT_PENDING_W = 8;
  // verilator lint_on UNUSEDPARAM

  typedef struct packed {
    logic [PAGE_W-1:0] page;
    logic [TENANT_W-1:0] tenant;
    logic in_hbm;
    logic [HOT_COUNT_W-1:0] count;
  } akm_hot_update_t;

  typedef struct packed {
    logic valid;
    logic [TENANT_W-1:0] tenant;
    logic [HOT_COUNT_W-1:0] count;
    logic [HOT_TAG_W-1:0] tag;
  } akm_hot_way_t;

  typedef akm_hot_way_t [HOT_WAYS-1:0] akm_hot_set_t;

  typedef enum logic [1:0] {
    HOT_OP_UPDATE = 2'd0,
    HOT_OP_DROP   = 2'd1,
    HOT_OP_SWEEP  = 2'd2
  } akm_hot_op_e;

  typedef struct packed {
    akm_hot_op_e op;
    logic [HOT_SET_W-1:0] set;
    akm_hot_update_t update;
  } akm_hot_req_t;

  // The tag is the page bits above the set, and the low bits stay unread
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [HOT_TAG_W-1:0] hot_tag_of(input logic [PAGE_W-1:0] page);
    return page[PAGE_W-1:HOT_SET_W+HOT_SUB_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [HOT_COUNT_W-1:0] hot_saturate(input logic [HOT_SUM_W-1:0] sum);
    return (sum > HOT_SUM_W'({HOT_COUNT_W{1'b1}})) ? '1 : HOT_COUNT_W'(sum);
  endfunction

endpackage
