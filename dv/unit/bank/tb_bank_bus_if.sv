// Testbench side of one bank: what the classes drive, and what crossed each channel at the last edge
interface tb_bank_bus_if (
    input logic clk
);
  import akm_pkg::*;

  // Driven by the testbench at the falling edge
  logic rst_n;
  akm_cfg_t cfg;
  logic req_valid;
  akm_line_req_t req;
  logic grant_ready;
  logic snoop_ready;
  logic snoop_done_valid;
  akm_snoop_done_t snoop_done;
  logic goack_valid;
  logic [LINE_ADDR_W-1:0] goack_line;
  logic lane_req_ready;
  logic lane_rsp_valid;
  akm_lane_rsp_t lane_rsp;
  logic wbb_query_valid;
  logic [LINE_ADDR_W-1:0] wbb_query_line;
  logic fence_valid;
  logic [PAGE_W-1:0] fence_page;
  logic flip_wake;
  logic flip_wake_failed;
  logic flip_wake_to_device;
  logic flip_req_ready;
  logic flip_req_refused;

  // The bank's outputs as they stand now, for backpressure and crossing sequences
  logic lane_req_valid_now;
  logic lane_req_write_now;
  logic snoop_valid_now;
  logic grant_valid_now;
  logic [NUM_TENANTS-1:0] hold_now;
  logic probe_only_now;
  logic flip_req_valid_now;
  logic [PAGE_W-1:0] flip_req_page_now;
  logic [TENANT_W-1:0] flip_req_tenant_now;

  // Registered at the rising edge. The bank's outputs sampled at an edge follow a reset edge
  // when the edge before had rst_n low.
  logic m_reset_edge = 1'b0;
  logic m_after_reset_edge = 1'b0;
  logic m_req_fire;
  akm_line_req_t m_req;
  logic [NUM_DEV_PORTS-1:0] m_rd_valid;
  akm_rd_rsp_t [NUM_DEV_PORTS-1:0] m_rd;
  logic [NUM_DEV_PORTS-1:0] m_wr_valid;
  akm_wr_rsp_t [NUM_DEV_PORTS-1:0] m_wr;
  logic m_grant_valid;
  logic m_grant_fire;
  akm_host_grant_t m_grant;
  logic m_snoop_valid;
  logic m_snoop_fire;
  akm_d2h_snp_t m_snoop;
  logic m_lane_valid;
  logic m_lane_fire;
  akm_lane_req_t m_lane_req;
  logic m_hit;
  logic m_miss;
  logic [TENANT_W-1:0] m_stat_tenant;
  logic m_probe_done;
  logic m_init_done;
  logic m_fault_valid;
  akm_fault_t m_fault;
  logic m_wbb_busy;
  logic m_flip_req_fire;
  logic m_flip_req_refused;
  logic [PAGE_W-1:0] m_flip_req_page;
  logic [TENANT_W-1:0] m_flip_req_tenant;

  // Park passes in S1 while a request waited at req
  int unsigned park_pass_with_req;

  // Write-backs issued after a wait in which eight or more other entries issued
  int unsigned wb_long_waits;

  // The buffer's offer in the next cycle and the lane queue as it will stand then, for a
  // lane that refuses chosen entries
  logic wb_next_valid_now;
  logic [WBB_W-1:0] wb_next_idx_now;
  int unsigned lane_queue_next_now;

  // Longest wait of a write-back from its first offer to its acceptance
  int unsigned wb_offer_wait_max;
endinterface
