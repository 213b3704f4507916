// HBM frame allocator: frame grants within per-tenant quotas and minimums,
// the accessed bitmap and the CLOCK hand that picks demotion victims.
// After reset the frame table is scanned against the remap table before any
// frame is granted. Frames come from a prefetch FIFO fed by the free list and
// the frontier, and every table and bitmap access goes through one memory
// source that keeps one access per memory line in flight.
module akm_frame
  import akm_pkg::*;
  import akm_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,
    akm_cfg_if.unit cfg,
    akm_accessed_if.alloc accessed[NUM_BANKS],
    akm_frame_if.alloc mig,
    akm_remap_order_if.frame remap_order,
    akm_mem_if.src mem,
    akm_tier_stat_if.alloc stat,
    akm_fault_if.src fault
);

  localparam int unsigned REGION_W = 4 * FRAME_W + FRAME_COUNT_W;

  // Restart after a region change
  logic [REGION_W-1:0] region;
  logic [REGION_W-1:0] region_q;
  logic restart_pending;
  logic restart;
  logic unit_rst_n;
  logic mem_idle;

  // Memory clients
  logic [CLIENTS-1:0] client_valid;
  logic [CLIENTS-1:0] client_ready;
  akm_frame_req_t [CLIENTS-1:0] client_req;
  logic [CLIENTS-1:0] answer_valid;
  logic [CTX_W-1:0] answer_ctx;
  logic [HBM_LINE_W-1:0] answer_line;
  logic answer_err;
  logic [DATA_W-1:0] answer_data;

  // Counts
  logic rebuild_start;
  logic rebuild_done;
  logic keep;
  logic [TENANT_W-1:0] keep_tenant;
  logic [ENTRY_IDX_W:0] lost;
  logic grant_open;
  logic take_fire;
  logic take_return;
  logic [TENANT_W-1:0] take_return_tenant;
  logic release_valid;
  logic [TENANT_W-1:0] release_tenant;
  logic freed;
  logic [FRAME_COUNT_W-1:0] dropped;
  logic [NUM_TENANTS-1:0] avail;
  logic [NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] held;
  logic [FRAME_COUNT_W-1:0] free_frames;

  // Lanes and hand into the bitmap
  logic [NUM_BANKS-1:0] lane_valid;
  logic [NUM_BANKS-1:0] lane_ready;
  logic [NUM_BANKS-1:0][FRAME_W-1:0] lane_frame;
  logic hand_want;
  logic [BITMAP_LINE_W-1:0] hand_line;
  logic [CHUNK_W-1:0] hand_chunk;
  logic hand_ready;
  logic [ENTRIES_PER_TABLE_LINE-1:0] hand_bits;
  logic hand_clear;
  logic [ENTRIES_PER_TABLE_LINE-1:0] hand_clear_mask;

  // Outputs before the reset gate
  logic req_valid;
  logic take_done;
  logic take_err;
  logic free_ready;
  logic demote_valid;
  logic [NUM_TENANTS-1:0] quota_drop;

  // Faults
  logic pool_fault;
  logic [TENANT_W-1:0] pool_fault_tenant;
  logic [HBM_LINE_W-1:0] pool_fault_line;
  logic bitmap_fault;
  logic [HBM_LINE_W-1:0] bitmap_fault_line;
  logic hand_fault;
  logic [HBM_LINE_W-1:0] hand_fault_line;
  logic rebuild_fault;
  logic [HBM_LINE_W-1:0] rebuild_fault_line;

  // The state on chip is only valid for the regions it was rebuilt from, so a
  // change of any of them drains the memory source and restarts the units
  assign region = {
    cfg.cfg.frame_table_base,
    cfg.cfg.remap_base,
    cfg.cfg.bitmap_base,
    cfg.cfg.frame_first,
    cfg.cfg.frame_count
  };

  always_ff @(posedge clk) begin
    region_q <= region;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_pending <= 1'b0;
      restart <= 1'b0;
    end else begin
      restart <= restart_pending && mem_idle && !restart;
      if (restart) begin
        restart_pending <= 1'b0;
      end else if (region != region_q) begin
        restart_pending <= 1'b1;
      end
    end
  end

  assign unit_rst_n = rst_n && !restart;

  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_lane
    assign lane_valid[lane] = accessed[lane].valid;
    assign lane_frame[lane] = accessed[lane].frame;
    assign accessed[lane].ready = lane_ready[lane] && unit_rst_n;
  end

  akm_frame_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .hold(restart_pending),
      .idle(mem_idle),
      .client_valid(client_valid),
      .client_ready(client_ready),
      .client_req(client_req),
      .answer_valid(answer_valid),
      .answer_ctx(answer_ctx),
      .answer_line(answer_line),
      .answer_err(answer_err),
      .answer_data(answer_data),
      .mem_req_valid(req_valid),
      .mem_req_ready(mem.req_ready),
      .mem_req(mem.req),
      .mem_rsp_valid(mem.rsp_valid),
      .mem_rsp(mem.rsp)
  );

  akm_frame_rebuild u_rebuild (
      .clk(clk),
      .rst_n(unit_rst_n),
      .frame_table_base(cfg.cfg.frame_table_base),
      .remap_base(cfg.cfg.remap_base),
      .frame_first(cfg.cfg.frame_first),
      .frame_count(cfg.cfg.frame_count),
      .rebuild_start(rebuild_start),
      .rebuild_done(rebuild_done),
      .keep(keep),
      .keep_tenant(keep_tenant),
      .lost(lost),
      .req_valid(client_valid[CLIENT_REBUILD]),
      .req_ready(client_ready[CLIENT_REBUILD]),
      .req(client_req[CLIENT_REBUILD]),
      .answer_valid(answer_valid[CLIENT_REBUILD]),
      .answer_ctx(answer_ctx[REBUILD_CTX_W-1:0]),
      .answer_err(answer_err),
      .answer_data(answer_data),
      .answer_line(answer_line),
      .fault_valid(rebuild_fault),
      .fault_line(rebuild_fault_line),
      .table_write_pending(remap_order.write_pending),
      .remap_reads_out(remap_order.reads_out)
  );

  akm_frame_quota u_quota (
      .clk(clk),
      .rst_n(unit_rst_n),
      .frame_quota(cfg.cfg.frame_quota),
      .frame_min(cfg.cfg.frame_min),
      .frame_count(cfg.cfg.frame_count),
      .rebuild_start(rebuild_start),
      .take(take_fire),
      .take_tenant(mig.take_tenant),
      .take_return(take_return),
      .take_return_tenant(take_return_tenant),
      .release_valid(release_valid),
      .release_tenant(release_tenant),
      .keep(keep),
      .keep_tenant(keep_tenant),
      .freed(freed),
      .lost(lost),
      .dropped(dropped),
      .grant_open(grant_open),
      .avail(avail),
      .held(held),
      .free_frames(free_frames)
  );

  akm_frame_pool u_pool (
      .clk(clk),
      .rst_n(unit_rst_n),
      .frame_table_base(cfg.cfg.frame_table_base),
      .frame_first(cfg.cfg.frame_first),
      .frame_count(cfg.cfg.frame_count),
      .rebuild_done(rebuild_done),
      .avail(avail),
      .take_valid(mig.take_valid),
      .take_tenant(mig.take_tenant),
      .take_page(mig.take_page),
      .take_done(take_done),
      .take_err(take_err),
      .take_frame(mig.take_frame),
      .free_valid(mig.free_valid),
      .free_ready(free_ready),
      .free_frame(mig.free_frame),
      .free_tenant(mig.free_tenant),
      .grant_open(grant_open),
      .take_fire(take_fire),
      .take_return(take_return),
      .take_return_tenant(take_return_tenant),
      .release_valid(release_valid),
      .release_tenant(release_tenant),
      .freed(freed),
      .dropped(dropped),
      .req_valid(client_valid[CLIENT_POOL]),
      .req_ready(client_ready[CLIENT_POOL]),
      .req(client_req[CLIENT_POOL]),
      .answer_valid(answer_valid[CLIENT_POOL]),
      .answer_ctx(answer_ctx),
      .answer_err(answer_err),
      .answer_data(answer_data),
      .answer_line(answer_line),
      .fault_valid(pool_fault),
      .fault_tenant(pool_fault_tenant),
      .fault_line(pool_fault_line)
  );

  // Outputs are quiet in every cycle of reset, including the first, when the
  // registers behind them still hold their old values
  assign mig.avail = rst_n ? avail : '0;
  assign mig.take_done = take_done && rst_n;
  assign mig.take_err = take_err && rst_n;
  assign mig.free_ready = free_ready && rst_n;
  assign mig.demote_valid = demote_valid && rst_n;
  assign mig.quota_drop = rst_n ? quota_drop : '0;
  assign mem.req_valid = req_valid && rst_n;

  akm_frame_bitmap u_bitmap (
      .clk(clk),
      .rst_n(unit_rst_n),
      .bitmap_base(cfg.cfg.bitmap_base),
      .lane_valid(lane_valid),
      .lane_ready(lane_ready),
      .lane_frame(lane_frame),
      .hand_want(hand_want),
      .hand_line(hand_line),
      .hand_chunk(hand_chunk),
      .hand_ready(hand_ready),
      .hand_bits(hand_bits),
      .hand_clear(hand_clear),
      .hand_clear_mask(hand_clear_mask),
      .req_valid(client_valid[CLIENT_BITMAP]),
      .req_ready(client_ready[CLIENT_BITMAP]),
      .req(client_req[CLIENT_BITMAP]),
      .answer_valid(answer_valid[CLIENT_BITMAP]),
      .answer_ctx(answer_ctx),
      .answer_err(answer_err),
      .answer_data(answer_data),
      .answer_line(answer_line),
      .fault_valid(bitmap_fault),
      .fault_line(bitmap_fault_line)
  );

  akm_frame_hand u_hand (
      .clk(clk),
      .rst_n(unit_rst_n),
      .frame_table_base(cfg.cfg.frame_table_base),
      .frame_first(cfg.cfg.frame_first),
      .frame_count(cfg.cfg.frame_count),
      .demote_enable(cfg.cfg.demote_enable),
      .free_watermark(cfg.cfg.free_watermark),
      .frame_quota(cfg.cfg.frame_quota),
      .frame_min(cfg.cfg.frame_min),
      .rebuild_done(rebuild_done),
      .free_frames(free_frames),
      .held(held),
      .release_valid(release_valid),
      .release_tenant(release_tenant),
      .demote_valid(demote_valid),
      .demote_ready(mig.demote_ready),
      .demote_frame(mig.demote_frame),
      .demote_page(mig.demote_page),
      .demote_tenant(mig.demote_tenant),
      .quota_wait(mig.quota_wait),
      .tokens_ok(mig.tokens_ok),
      .quota_drop(quota_drop),
      .bitmap_want(hand_want),
      .bitmap_line(hand_line),
      .bitmap_chunk(hand_chunk),
      .bitmap_ready(hand_ready),
      .bitmap_bits(hand_bits),
      .bitmap_clear(hand_clear),
      .bitmap_clear_mask(hand_clear_mask),
      .req_valid(client_valid[CLIENT_HAND]),
      .req_ready(client_ready[CLIENT_HAND]),
      .req(client_req[CLIENT_HAND]),
      .answer_valid(answer_valid[CLIENT_HAND]),
      .answer_ctx(answer_ctx[HAND_CTX_W-1:0]),
      .answer_err(answer_err),
      .answer_data(answer_data),
      .answer_line(answer_line),
      .fault_valid(hand_fault),
      .fault_line(hand_fault_line)
  );

  // Status
  assign stat.free_frames = free_frames;
  assign stat.rebuild_done = rebuild_done && rst_n;

  // Faults: answers come one per cycle, so at most one unit reports at once
  assign fault.valid = (pool_fault || bitmap_fault || hand_fault || rebuild_fault) && rst_n;
  assign fault.fault.kind = FLT_FRAME_ERR;
  assign fault.fault.source = FSRC_FRAME;
  assign fault.fault.tenant = pool_fault ? pool_fault_tenant : '0;
  assign fault.fault.line = {
    (LINE_ADDR_W - HBM_LINE_W)'(0),
    pool_fault ? pool_fault_line
        : bitmap_fault ? bitmap_fault_line : hand_fault ? hand_fault_line : rebuild_fault_line
  };

endmodule
