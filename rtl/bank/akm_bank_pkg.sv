// Types and sizes private to the cache bank

package akm_bank_pkg;
  import akm_pkg::*;

  // Trackers: tenant MSHRs first, then the snoop-filter eviction trackers
  localparam int unsigned SF_EVICT_TRACKERS = 4;
  localparam int unsigned TRACKERS = MSHRS + SF_EVICT_TRACKERS;
  localparam int unsigned TRACKER_W = 8;

  // Replay queue
  localparam int unsigned REPLAY_ENTRIES = 36;
  localparam int unsigned REPLAY_W = 6;
  localparam int unsigned REPLAY_PROBE_RESERVE = 4;
  localparam int unsigned REPLAY_COUNT_W = 6;

  // Host park array: one entry for every host request that can be at a bank
  // unanswered, which the host agent's 32 answer slots per port bound
  localparam int unsigned HOST_ANSWER_SLOTS = 32;
  localparam int unsigned PARK_ENTRIES = NUM_HOST_PORTS * HOST_ANSWER_SLOTS;
  localparam int unsigned PARK_W = 6;

  // Outstanding snoops per bank, also the depth of the snoop result queue
  localparam int unsigned SNOOPS_MAX = 4;
  localparam int unsigned SNOOP_COUNT_W = 3;

  // Room for every host op between S1 and the grant queue's output
  localparam int unsigned GRANT_DEPTH = 6;
  localparam int unsigned LANE_OUT_DEPTH = 4;
  localparam int unsigned PLRU_W = BANK_WAYS - 1;
  localparam int unsigned DATA_DEPTH = BANK_SETS * 4;

  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } akm_mesi_e;

  typedef enum logic [1:0] {
    HOST_NONE = 2'd0,
    HOST_S = 2'd1,
    HOST_E = 2'd2
  } akm_host_state_e;

  typedef struct packed {
    logic [BANK_TAG_W-1:0] tag;
    akm_mesi_e state;
    logic dirty;
    logic bias_known;
    logic bias_dev;
    logic [TENANT_W-1:0] tenant;
  } akm_tag_entry_t;

  typedef struct packed {
    logic [PLRU_W-1:0] plru;
    akm_tag_entry_t [BANK_WAYS-1:0] way;
  } akm_tag_set_t;

  // A locked entry belongs to a line with a tracker in flight. A locked entry
  // in HOST_NONE is a way kept for the request that evicted its last owner.
  typedef struct packed {
    logic [SF_TAG_W-1:0] tag;
    akm_host_state_e state;
    logic lock;
    logic [TENANT_W-1:0] tenant;
  } akm_sf_entry_t;

  typedef struct packed {
    logic [PLRU_W-1:0] plru;
    akm_sf_entry_t [SF_WAYS-1:0] way;
  } akm_sf_set_t;

  typedef enum logic [1:0] {
    PIPE_REQUEST = 2'd0,
    PIPE_GOACK = 2'd1,
    PIPE_SNOOP_DONE = 2'd2,
    PIPE_SCRUB = 2'd3
  } akm_pipe_kind_e;

  // A scrub tracker back-invalidates the host copy of a line whose
  // write-back failed
  typedef enum logic [2:0] {
    TRK_FILL = 3'd0,
    TRK_GO_HOLD = 3'd1,
    TRK_SNOOP = 3'd2,
    TRK_SF_EVICT = 3'd3,
    TRK_SCRUB = 3'd4
  } akm_trk_kind_e;

  typedef enum logic [1:0] {
    WAIT_TRACKER  = 2'd0,
    WAIT_RESOURCE = 2'd1,
    WAIT_PREVIOUS = 2'd2,
    WAIT_FLIP     = 2'd3
  } akm_wait_e;

  typedef enum logic [1:0] {
    RQ_IDLE   = 2'd0,
    RQ_WAIT   = 2'd1,
    RQ_READY  = 2'd2,
    RQ_ISSUED = 2'd3
  } akm_rq_state_e;

  typedef enum logic [1:0] {
    PARK_IDLE   = 2'd0,
    PARK_WAIT   = 2'd1,
    PARK_READY  = 2'd2,
    PARK_ISSUED = 2'd3
  } akm_park_state_e;

  // Request fields without the payload
  typedef struct packed {
    akm_op_e op;
    logic [SRC_W-1:0] src;
    logic [LINE_ADDR_W-1:0] line;
    logic [TENANT_W-1:0] tenant;
    logic [REQ_TAG_W-1:0] tag;
  } akm_req_ctl_t;

  typedef struct packed {
    logic [STRB_W-1:0] be;
    logic [DATA_W-1:0] data;
  } akm_payload_t;

  // A fill tracker, and a snoop tracker for a device read, own their request:
  // the request leaves the replay queue and the tracker issues it again once
  // the line's data is in
  typedef struct packed {
    akm_trk_kind_e kind;
    akm_op_e op;
    logic [SRC_W-1:0] src;
    logic [LINE_ADDR_W-1:0] line;
    logic [TENANT_W-1:0] tenant;
    logic [REQ_TAG_W-1:0] tag;
    logic from_wbb;
    logic from_payload;
    logic wbb_valid;
    logic [WBB_W-1:0] wbb_idx;
    akm_dsnp_e snoop_op;
    logic need_fill;
    logic need_snoop;
    logic data_arrived;
    logic fill_err;
    logic bias_only;
    logic bias_valid;
    logic bias_dev;
    logic bias_logged;
    logic [SF_TAG_W-1:0] reserve_tag;
  } akm_trk_entry_t;

  // One op in S1 to S3
  typedef struct packed {
    logic valid;
    akm_pipe_kind_e kind;
    akm_req_ctl_t ctl;
    logic replay;
    logic park;
    logic park_failed;
    logic [PARK_W-1:0] park_idx;
    logic bias_logged;
    logic [REPLAY_W-1:0] rq_idx;
    logic [TRACKER_W-1:0] trk;
    logic fill;
    logic snoop_shared;
    logic snoop_dirty;
    logic [BANK_SET_W-1:0] set;
    logic writer;
    logic host;
  } akm_pipe_op_t;

  // Tag and filter compares of S2, used by the decision in S3
  typedef struct packed {
    logic hit;
    logic [BANK_WAY_W-1:0] hit_way;
    logic [BANK_WAY_W-1:0] victim_way;
    logic victim_dirty;
    logic [LINE_ADDR_W-1:0] victim_line;
    logic sf_hit;
    logic [BANK_WAY_W-1:0] sf_way;
    logic sf_free_any;
    logic [BANK_WAY_W-1:0] sf_free_way;
    logic sf_victim_valid;
    logic [BANK_WAY_W-1:0] sf_victim_way;
    logic [LINE_ADDR_W-1:0] sf_victim_line;
    logic [BANK_WAY_W-1:0] probe_way;
    logic [LINE_ADDR_W-1:0] probe_line;
    logic probe_in_range;
  } akm_lookup_t;

  // Work for the data stages, decided in S3
  typedef struct packed {
    logic valid;
    logic host;
    logic data_read;
    logic data_write;
    logic [BANK_WAY_W-1:0] way;
    logic [BANK_SET_W-1:0] set;
    logic base_fill;
    logic [STRB_W-1:0] be;
    logic rd_rsp;
    logic wr_rsp;
    logic [DEV_PORT_W-1:0] port;
    logic [REQ_TAG_W-1:0] tag;
    logic err;
    logic rsp_from_fill;
    logic grant;
    akm_drsp_e grant_op;
    logic [LINE_ADDR_W-1:0] line;
    logic wbb_write;
    logic [WBB_W-1:0] wbb_idx;
    logic wbb_from_ram;
  } akm_data_action_t;

  // A write-back buffer entry taken by a decision: a free one (allocate) or
  // the line's own entry, whose data the new write replaces
  typedef struct packed {
    logic valid;
    logic allocate;
    logic [WBB_W-1:0] idx;
    logic [LINE_ADDR_W-1:0] line;
    logic [TENANT_W-1:0] tenant;
    logic probe;
  } akm_wbb_claim_t;

  // Outcome of akm_bank_decide_op, in the order akm_bank_decide unpacks it
  typedef struct packed {
    logic done;
    logic wait_now;
    akm_wait_e wait_kind;
    logic [TRACKER_W-1:0] wait_trk;
    logic wait_ready;
    akm_tag_set_t tag_new;
    akm_sf_set_t sf_new;
    logic trk_alloc_valid;
    logic [TRACKER_W-1:0] trk_alloc_idx;
    akm_trk_entry_t new_trk;
    logic trk_free_valid;
    logic trk_update_valid;
    akm_trk_entry_t trk_update_entry;
    logic payload_save;
    logic [MSHR_W-1:0] payload_idx;
    akm_wbb_claim_t claim;
    logic pin_valid;
    logic release_valid;
    akm_data_action_t action;
    logic flip_ask;
    logic release_reservation;
    logic probe_done_now;
    logic fault_valid;
    akm_fault_t fault;
  } akm_op_decision_t;

  // Everything the S3 decision does, in the order akm_bank_decide packs it
  typedef struct packed {
    logic done;
    logic wait_now;
    akm_wait_e wait_kind;
    logic [TRACKER_W-1:0] wait_trk;
    logic wait_ready;
    logic wait_prev_valid;
    logic [REPLAY_W-1:0] wait_prev_idx;
    akm_tag_set_t tag_new;
    akm_sf_set_t sf_new;
    logic trk_alloc_valid;
    logic [TRACKER_W-1:0] trk_alloc_idx;
    akm_trk_entry_t trk_alloc_entry;
    logic trk_free_valid;
    logic [TRACKER_W-1:0] trk_free_idx;
    logic trk_hold_valid;
    logic [TRACKER_W-1:0] trk_hold_idx;
    logic trk_update_valid;
    akm_trk_entry_t trk_update_entry;
    logic payload_save;
    logic [MSHR_W-1:0] payload_idx;
    akm_wbb_claim_t claim;
    logic pin_valid;
    logic [WBB_W-1:0] pin_idx;
    logic unpin_valid;
    logic [WBB_W-1:0] unpin_idx;
    logic release_valid;
    logic [WBB_W-1:0] release_idx;
    akm_data_action_t action;
    logic flip_ask;
    logic bias_logged;
    logic stat_hit;
    logic stat_miss;
    logic probe_done_now;
    logic fault_valid;
    akm_fault_t fault;
  } akm_decision_t;

  // Lane tags: fills carry the tracker, write-backs the buffer entry
  function automatic logic [LANE_TAG_W-1:0] fill_lane_tag(input logic [MSHR_W-1:0] index);
    return {1'b0, index};
  endfunction

  function automatic logic [LANE_TAG_W-1:0] wb_lane_tag(input logic [WBB_W-1:0] index);
    return {1'b1, (LANE_TAG_W - 1 - WBB_W)'(0), index};
  endfunction

  // Trackers with a snoop to the host outstanding or answered
  function automatic logic is_snoop_kind(input akm_trk_kind_e kind);
    return kind == TRK_SNOOP || kind == TRK_SF_EVICT || kind == TRK_SCRUB;
  endfunction

  function automatic logic is_host_src(input logic [SRC_W-1:0] src);
    return src == SRC_HOST;
  endfunction

  // Ops that may write the data array a stage after their read. A full-line
  // write reads nothing unless it moves a dirty victim out.
  function automatic logic is_writer_op(input akm_op_e op, input logic [STRB_W-1:0] be);
    return (op == OP_DEV_WR || op == OP_H_WRLINE) && !(&be);
  endfunction


  function automatic logic is_probe_op(input akm_op_e op);
    return op == OP_PRB_FLUSH_LINE || op == OP_PRB_INV_LINE ||
        op == OP_PRB_FLUSH_WAY || op == OP_PRB_INV_WAY ||
        op == OP_PRB_FLIP_HOST || op == OP_PRB_FLIP_DEV;
  endfunction

  // Host requests that need the page's bias before they are answered
  function automatic logic is_host_access_op(input akm_op_e op);
    return op == OP_H_RDSHARED || op == OP_H_RDOWN || op == OP_H_WRLINE;
  endfunction

  function automatic logic is_way_probe_op(input akm_op_e op);
    return op == OP_PRB_FLUSH_WAY || op == OP_PRB_INV_WAY;
  endfunction

  // Set index of an op: way probes carry {way, set} in the low line bits
  function automatic logic [BANK_SET_W-1:0] op_set_of(input akm_op_e op,
                                                      input logic [LINE_ADDR_W-1:0] line);
    if (is_way_probe_op(op)) begin
      return line[BANK_SET_W-1:0];
    end
    return bank_set_of(line);
  endfunction

  function automatic logic [DATA_W-1:0] merge_bytes(
      input logic [DATA_W-1:0] base, input logic [DATA_W-1:0] update, input logic [STRB_W-1:0] be);
    logic [DATA_W-1:0] result;
    for (int i = 0; i < STRB_W; i++) begin
      result[8*i+:8] = be[i] ? update[8*i+:8] : base[8*i+:8];
    end
    return result;
  endfunction

  // Tree pseudo-LRU: node bits point toward the next victim, so an access
  // sets every node on its path to point away from it
  function automatic logic [PLRU_W-1:0] plru_touch(input logic [PLRU_W-1:0] bits,
                                                   input logic [BANK_WAY_W-1:0] way);
    logic [PLRU_W-1:0] result;
    result = bits;
    result[0] = !way[3];
    result[1+way[3]] = !way[2];
    result[3+way[3:2]] = !way[1];
    result[7+way[3:1]] = !way[0];
    return result;
  endfunction

endpackage
