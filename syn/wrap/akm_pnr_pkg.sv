// Flat port types of the layout wrappers, one struct per interface direction

package akm_pnr_pkg;
  import akm_pkg::*;

  // Forward is the direction of the side that starts a transfer
  typedef struct packed {
    logic valid;
    akm_line_req_t req;
  } akm_line_req_forward_t;

  typedef struct packed {
    logic [NUM_DEV_PORTS-1:0] rd_valid;
    akm_rd_rsp_t [NUM_DEV_PORTS-1:0] rd;
    logic [NUM_DEV_PORTS-1:0] wr_valid;
    akm_wr_rsp_t [NUM_DEV_PORTS-1:0] wr;
  } akm_dev_rsp_forward_t;

  typedef struct packed {
    logic valid;
    akm_fault_t fault;
  } akm_fault_forward_t;

  typedef struct packed {
    logic hit;
    logic miss;
    logic [TENANT_W-1:0] tenant;
    logic probe_done;
    logic init_done;
  } akm_bank_stat_forward_t;

  // Bank to host agent, and back
  typedef struct packed {
    logic grant_valid;
    akm_host_grant_t grant;
    logic snoop_valid;
    akm_d2h_snp_t snoop;
  } akm_host_bank_forward_t;

  typedef struct packed {
    logic grant_ready;
    logic snoop_ready;
    logic snoop_done_valid;
    akm_snoop_done_t snoop_done;
    logic goack_valid;
    logic [LINE_ADDR_W-1:0] goack_line;
  } akm_host_bank_backward_t;

  // Bank to lane, and back
  typedef struct packed {
    logic req_valid;
    akm_lane_req_t req;
  } akm_lane_forward_t;

  typedef struct packed {
    logic req_ready;
    logic [NUM_TENANTS-1:0] busy;
    logic rsp_valid;
    akm_lane_rsp_t rsp;
  } akm_lane_backward_t;

  // Memory source to memory ports, and back
  typedef struct packed {
    logic req_valid;
    akm_mem_req_t req;
  } akm_mem_forward_t;

  typedef struct packed {
    logic req_ready;
    logic rsp_valid;
    akm_mem_rsp_t rsp;
  } akm_mem_backward_t;

  // Lane to remap cache, and back
  typedef struct packed {
    logic req_valid;
    akm_remap_req_t req;
  } akm_remap_forward_t;

  typedef struct packed {
    logic req_ready;
    logic rsp_valid;
    akm_remap_rsp_t rsp;
    logic shoot_valid;
    logic [PAGE_W-1:0] shoot_page;
  } akm_remap_backward_t;

  // Lane to migration engine, and back
  typedef struct packed {
    logic valid;
    logic [PAGE_W-1:0] page;
    logic [LINE_IN_PAGE_W-1:0] line_in_page;
    logic write;
    logic wdone_valid;
    logic [MIG_SLOT_W-1:0] wdone_slot;
    logic [LINE_IN_PAGE_W-1:0] wdone_line_in_page;
    logic [1:0] epoch_busy;
  } akm_mig_lookup_forward_t;

  typedef struct packed {
    logic hit;
    logic [MIG_SLOT_W-1:0] slot;
    logic read_dest;
    logic write_both;
    logic write_wait;
    akm_remap_entry_t dest;
    logic wake;
    logic epoch;
  } akm_mig_lookup_backward_t;

  // Lane reports
  typedef struct packed {
    logic valid;
    logic [PAGE_W-1:0] page;
    logic [TENANT_W-1:0] tenant;
    logic in_hbm;
  } akm_hot_report_forward_t;

  typedef struct packed {
    logic valid;
    logic [FRAME_W-1:0] frame;
  } akm_accessed_forward_t;

  // Migration engine to remap unit, and back
  typedef struct packed {
    logic write_valid;
    logic [PAGE_W-1:0] write_page;
    akm_remap_entry_t write_entry;
    logic shoot_valid;
    logic [PAGE_W-1:0] shoot_page;
  } akm_shootdown_forward_t;

  typedef struct packed {
    logic write_ready;
    logic write_done;
    logic write_err;
    logic shoot_ready;
  } akm_shootdown_backward_t;

  // Hotness tracker to migration engine, and back
  typedef struct packed {
    logic [NUM_TENANTS-1:0] head_valid;
    logic [NUM_TENANTS-1:0][PAGE_W-1:0] head_page;
  } akm_candidate_forward_t;

  typedef struct packed {
    logic pop_valid;
    logic [TENANT_W-1:0] pop_tenant;
    logic drop_valid;
    logic [TENANT_W-1:0] drop_tenant;
    logic [PAGE_W-1:0] drop_page;
  } akm_candidate_backward_t;

  // Migration engine to bank write-back buffer, and back
  typedef struct packed {
    logic valid;
    logic [LINE_ADDR_W-1:0] line;
  } akm_wbb_query_forward_t;

  // Migration engine to frame allocator, and back
  typedef struct packed {
    logic take_valid;
    logic [TENANT_W-1:0] take_tenant;
    logic [PAGE_W-1:0] take_page;
    logic free_valid;
    logic [FRAME_W-1:0] free_frame;
    logic [TENANT_W-1:0] free_tenant;
    logic demote_ready;
    logic [NUM_TENANTS-1:0] quota_wait;
    logic [NUM_TENANTS-1:0] tokens_ok;
  } akm_frame_forward_t;

  typedef struct packed {
    logic [NUM_TENANTS-1:0] avail;
    logic take_done;
    logic take_err;
    logic [FRAME_W-1:0] take_frame;
    logic free_ready;
    logic demote_valid;
    logic [FRAME_W-1:0] demote_frame;
    logic [PAGE_W-1:0] demote_page;
    logic [TENANT_W-1:0] demote_tenant;
    logic [NUM_TENANTS-1:0] quota_drop;
  } akm_frame_backward_t;

  // Tiering statistics to control, one struct per source
  typedef struct packed {
    logic [2:0] untracked;
    logic [2:0] hot_dropped;
    logic hot_ready;
  } akm_hot_stat_forward_t;

  typedef struct packed {
    logic promoted;
    logic [TENANT_W-1:0] promoted_tenant;
    logic demoted;
    logic [TENANT_W-1:0] demoted_tenant;
    logic mig_dropped;
  } akm_mig_stat_forward_t;

  typedef struct packed {
    logic [FRAME_COUNT_W-1:0] free_frames;
    logic rebuild_done;
  } akm_frame_stat_forward_t;

endpackage
