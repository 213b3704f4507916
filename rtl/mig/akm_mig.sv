// Migration engine: promotions from the candidate queue, demotions from the
// CLOCK hand, bias flips, and the lanes' view of pages in flight.
// Eight slots copy pages (seven promote, one demotes) and the ninth flips a
// page's bias. They share one memory source (akm_mig_copy), the starts and
// frame takes (akm_mig_start), and the table-write, shootdown, drop and fault
// ports (akm_mig_retire).
module akm_mig
  import akm_pkg::*;
  import akm_mig_pkg::*;
(
    input logic clk,
    input logic rst_n,
    akm_cfg_if.unit cfg,
    akm_mig_lookup_if.mig lookup[NUM_BANKS],
    akm_shootdown_if.mig shootdown,
    akm_wbb_query_if.mig wbb[NUM_BANKS],
    akm_candidate_if.mig cand,
    akm_frame_if.mig frame,
    akm_mem_if.src mem,
    akm_tier_stat_if.mig stat,
    akm_fault_if.src fault,
    akm_flip_if.mig flip[NUM_BANKS],
    akm_flip_ctrl_if.mig flip_ctrl
);

  localparam int unsigned EPOCH_SETTLE = 4;

  typedef enum logic [1:0] {
    EPOCH_IDLE,
    EPOCH_SETTLING,
    EPOCH_WAITING
  } akm_epoch_state_e;

  // Lane and bank ports as arrays
  logic [NUM_BANKS-1:0] lookup_valid;
  logic [NUM_BANKS-1:0][PAGE_W-1:0] lookup_page;
  logic [NUM_BANKS-1:0][LINE_IN_PAGE_W-1:0] lookup_line;
  logic [NUM_BANKS-1:0] lookup_write;
  logic [NUM_BANKS-1:0] answer_hit;
  logic [NUM_BANKS-1:0][MIG_SLOT_W-1:0] answer_slot;
  logic [NUM_BANKS-1:0] answer_read_dest;
  logic [NUM_BANKS-1:0] answer_write_both;
  logic [NUM_BANKS-1:0] answer_write_wait;
  akm_remap_entry_t [NUM_BANKS-1:0] answer_dest;
  logic [NUM_BANKS-1:0] wdone_valid;
  logic [NUM_BANKS-1:0][MIG_SLOT_W-1:0] wdone_slot;
  logic [NUM_BANKS-1:0][LINE_IN_PAGE_W-1:0] wdone_line;
  logic [NUM_BANKS-1:0][1:0] epoch_busy;
  logic [NUM_BANKS-1:0] wbb_valid;
  logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] wbb_line;
  logic [NUM_BANKS-1:0] wbb_busy;
  logic [NUM_BANKS-1:0] flip_req_valid;
  logic [NUM_BANKS-1:0][PAGE_W-1:0] flip_req_page;
  logic [NUM_BANKS-1:0][TENANT_W-1:0] flip_req_tenant;
  logic [NUM_BANKS-1:0] flip_req_ready;
  logic [NUM_BANKS-1:0] flip_req_refused;
  logic fence_valid;
  logic flip_wake;
  logic flip_wake_failed;
  logic flip_wake_to_device;
  logic flip_busy;
  logic flip_hold;
  logic [PAGE_W-1:0] flip_page;
  logic wake_delay;
  logic wake;
  logic epoch;

  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_lane
    assign lookup_valid[lane] = lookup[lane].valid;
    assign lookup_page[lane] = lookup[lane].page;
    assign lookup_line[lane] = lookup[lane].line_in_page;
    assign lookup_write[lane] = lookup[lane].write;
    assign lookup[lane].hit = answer_hit[lane];
    assign lookup[lane].slot = answer_slot[lane];
    assign lookup[lane].read_dest = answer_read_dest[lane];
    assign lookup[lane].write_both = answer_write_both[lane];
    assign lookup[lane].write_wait = answer_write_wait[lane];
    assign lookup[lane].dest = answer_dest[lane];
    assign wdone_valid[lane] = lookup[lane].wdone_valid;
    assign wdone_slot[lane] = lookup[lane].wdone_slot;
    assign wdone_line[lane] = lookup[lane].wdone_line_in_page;
    assign lookup[lane].wake = wake;
    assign lookup[lane].epoch = epoch;
    assign epoch_busy[lane] = lookup[lane].epoch_busy;
    assign wbb[lane].valid = wbb_valid[lane];
    assign wbb[lane].line = wbb_line[lane];
    assign wbb_busy[lane] = wbb[lane].busy;
    assign flip[lane].fence_valid = fence_valid;
    assign flip[lane].fence_page = flip_page;
    assign flip[lane].wake = flip_wake;
    assign flip[lane].wake_failed = flip_wake_failed;
    assign flip[lane].wake_to_device = flip_wake_to_device;
    assign flip[lane].req_refused = flip_req_refused[lane];
    assign flip_req_valid[lane] = flip[lane].req_valid;
    assign flip_req_page[lane] = flip[lane].req_page;
    assign flip_req_tenant[lane] = flip[lane].req_tenant;
    assign flip[lane].req_ready = flip_req_ready[lane];
  end

  // Slot signals
  akm_mig_state_e [OPS-1:0] slot_state;
  logic [OPS-1:0] slot_demote;
  logic [OPS-1:0][PAGE_W-1:0] slot_page;
  logic [OPS-1:0][TENANT_W-1:0] slot_tenant;
  logic [OPS-1:0][FRAME_W-1:0] slot_frame;
  logic [OPS-1:0] slot_visible;
  akm_remap_entry_t [OPS-1:0] slot_dest;
  logic [OPS-1:0][LINES_PER_PAGE-1:0] slot_copied;
  logic [OPS-1:0][LINES_PER_PAGE-1:0] slot_copy_busy;
  logic [OPS-1:0] slot_busy;
  logic [OPS-1:0] duplicate;

  logic [OPS-1:0] alloc;
  logic alloc_demote;
  logic [PAGE_W-1:0] alloc_page;
  logic [TENANT_W-1:0] alloc_tenant;
  logic [FRAME_W-1:0] alloc_frame;

  logic [MIG_SLOTS-1:0] table_req;
  logic [MIG_SLOTS-1:0] table_grant;
  logic [MIG_SLOTS-1:0] table_rsp_valid;
  logic [OPS-1:0] take_req;
  logic [OPS-1:0] take_grant;
  logic [OPS-1:0] take_refused;
  logic [OPS-1:0] take_done;
  logic [OPS-1:0] issue_req;
  logic [OPS-1:0][LINE_IN_PAGE_W-1:0] issue_line;
  logic [OPS-1:0][BUFFER_W-1:0] issue_buffer;
  logic [OPS-1:0] issue_grant;
  logic [OPS-1:0] issue_raced;
  logic [OPS-1:0] query_done;
  logic query_busy;
  logic [LINE_IN_PAGE_W-1:0] query_line;
  logic [BUFFER_W-1:0] query_buffer;
  logic [OPS-1:0] read_rsp_valid;
  logic [OPS-1:0] write_req;
  logic [OPS-1:0][BUFFER_W-1:0] write_buffer;
  logic [OPS-1:0][LINE_IN_PAGE_W-1:0] write_line;
  logic [OPS-1:0] write_grant;
  logic [OPS-1:0] write_rsp_valid;
  logic rsp_err;
  akm_remap_entry_t rsp_entry;
  logic [BUFFER_W-1:0] rsp_buffer;
  logic [LINE_IN_PAGE_W-1:0] rsp_line;
  logic [OPS-1:0][NUM_BANKS-1:0] write_seen;
  logic [OPS-1:0][NUM_BANKS-1:0] write_proceed;
  logic [OPS-1:0][NUM_BANKS-1:0] write_park;
  logic [OPS-1:0][NUM_BANKS-1:0] slot_wdone;
  logic [MIG_SLOTS-1:0] commit_req;
  logic [MIG_SLOTS-1:0] commit_grant;
  logic [MIG_SLOTS-1:0] commit_done;
  logic [MIG_SLOTS-1:0] shoot_req;
  logic [MIG_SLOTS-1:0] shoot_grant;
  logic [OPS-1:0] drop_req;
  akm_mig_drop_t [OPS-1:0] slot_drop;
  logic [OPS-1:0] drop_grant;
  logic [MIG_SLOTS-1:0] fault_req;
  logic [MIG_SLOTS-1:0] fault_grant;
  logic [OPS-1:0] drain_req;
  logic [OPS-1:0] epoch_flip;
  logic drain_done;
  logic [OPS-1:0] free_req;
  logic [OPS-1:0] free_grant;
  logic [OPS-1:0] wake_event;
  logic [MIG_SLOTS-1:0] table_read_hold;
  logic table_write_busy;
  logic [TABLE_LINE_W-1:0] table_write_line;
  logic table_read_busy;
  logic [TABLE_LINE_W-1:0] table_read_line;
  logic table_read_start;
  logic [TABLE_LINE_W-1:0] table_start_line;

  for (genvar index = 0; index < OPS; index++) begin : g_slot
    for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_wdone
      assign slot_wdone[index][lane] = wdone_valid[lane] &&
          (wdone_slot[lane] == MIG_SLOT_W'(index));
    end

    akm_mig_slot u_slot (
        .clk(clk),
        .rst_n(rst_n),
        .alloc(alloc[index]),
        .alloc_demote(alloc_demote),
        .alloc_page(alloc_page),
        .alloc_tenant(alloc_tenant),
        .alloc_frame(alloc_frame),
        .duplicate(duplicate[index]),
        .state(slot_state[index]),
        .demote(slot_demote[index]),
        .page(slot_page[index]),
        .tenant(slot_tenant[index]),
        .frame(slot_frame[index]),
        .visible(slot_visible[index]),
        .dest(slot_dest[index]),
        .table_req(table_req[index]),
        .table_grant(table_grant[index]),
        .table_rsp_valid(table_rsp_valid[index]),
        .table_rsp_err(rsp_err),
        .table_rsp_entry(rsp_entry),
        .take_req(take_req[index]),
        .take_grant(take_grant[index]),
        .take_refused(take_refused[index]),
        .take_done(take_done[index]),
        .take_err(frame.take_err),
        .take_frame(frame.take_frame),
        .issue_req(issue_req[index]),
        .issue_line(issue_line[index]),
        .issue_buffer(issue_buffer[index]),
        .issue_grant(issue_grant[index]),
        .issue_raced(issue_raced[index]),
        .query_done(query_done[index]),
        .query_busy(query_busy),
        .query_line(query_line),
        .query_buffer(query_buffer),
        .read_rsp_valid(read_rsp_valid[index]),
        .read_rsp_buffer(rsp_buffer),
        .read_rsp_err(rsp_err),
        .write_req(write_req[index]),
        .write_buffer(write_buffer[index]),
        .write_line(write_line[index]),
        .write_grant(write_grant[index]),
        .write_rsp_valid(write_rsp_valid[index]),
        .write_rsp_line(rsp_line),
        .write_rsp_err(rsp_err),
        .lane_write_seen(write_seen[index]),
        .lane_write_proceed(write_proceed[index]),
        .lane_write_park(write_park[index]),
        .lane_line(lookup_line),
        .wdone_valid(slot_wdone[index]),
        .wdone_line(wdone_line),
        .copied(slot_copied[index]),
        .copy_busy(slot_copy_busy[index]),
        .commit_req(commit_req[index]),
        .commit_grant(commit_grant[index]),
        .commit_done(commit_done[index]),
        .commit_err(shootdown.write_err),
        .shoot_req(shoot_req[index]),
        .shoot_grant(shoot_grant[index]),
        .drop_req(drop_req[index]),
        .drop(slot_drop[index]),
        .drop_grant(drop_grant[index]),
        .fault_req(fault_req[index]),
        .fault_grant(fault_grant[index]),
        .drain_req(drain_req[index]),
        .flip(epoch_flip[index]),
        .drain_done(drain_done),
        .free_req(free_req[index]),
        .free_grant(free_grant[index]),
        .wake_event(wake_event[index])
    );
  end

  for (genvar index = 0; index < OPS; index++) begin : g_busy
    assign slot_busy[index] = (slot_state[index] != SLOT_IDLE);
  end

  // A page is in flight in at most one slot; the younger duplicate drops
  always_comb begin
    for (int index = 0; index < int'(OPS); index++) begin
      duplicate[index] = 1'b0;
      for (int other = 0; other < int'(OPS); other++) begin
        if ((other != index) && slot_busy[other] && (slot_page[other] == slot_page[index])) begin
          duplicate[index] = 1'b1;
        end
      end
    end
  end

  // Every slot's page, tenant and table entry, the flip slot on top
  logic [MIG_SLOTS-1:0][PAGE_W-1:0] all_page;
  logic [MIG_SLOTS-1:0][TENANT_W-1:0] all_tenant;
  akm_remap_entry_t [MIG_SLOTS-1:0] all_dest;
  logic [MIG_SLOTS-1:0] all_demote;
  logic [TENANT_W-1:0] flip_tenant;
  akm_remap_entry_t flip_dest;

  assign all_page   = {flip_page, slot_page};
  assign all_tenant = {flip_tenant, slot_tenant};
  assign all_dest   = {flip_dest, slot_dest};
  assign all_demote = {1'b0, slot_demote};

  akm_mig_lookup u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_valid(lookup_valid),
      .lookup_page(lookup_page),
      .lookup_line(lookup_line),
      .lookup_write(lookup_write),
      .slot_visible(slot_visible),
      .slot_page(slot_page),
      .slot_copied(slot_copied),
      .slot_copy_busy(slot_copy_busy),
      .slot_dest(slot_dest),
      .hit(answer_hit),
      .slot(answer_slot),
      .read_dest(answer_read_dest),
      .write_both(answer_write_both),
      .write_wait(answer_write_wait),
      .dest(answer_dest),
      .write_seen(write_seen),
      .write_proceed(write_proceed),
      .write_park(write_park)
  );

  akm_mig_copy u_copy (
      .clk(clk),
      .rst_n(rst_n),
      .remap_base(cfg.cfg.remap_base),
      .slot_page(all_page),
      .slot_frame({FRAME_W'(0), slot_frame}),
      .slot_demote({1'b0, slot_demote}),
      .table_req(table_req),
      .table_grant(table_grant),
      .table_read_hold(table_read_hold),
      .table_write_busy(table_write_busy),
      .table_write_line(table_write_line),
      .table_read_busy(table_read_busy),
      .table_read_line(table_read_line),
      .table_read_start(table_read_start),
      .table_start_line(table_start_line),
      .issue_req(issue_req),
      .issue_line(issue_line),
      .issue_buffer(issue_buffer),
      .issue_grant(issue_grant),
      .issue_raced(issue_raced),
      .query_done(query_done),
      .query_busy(query_busy),
      .query_line(query_line),
      .query_buffer(query_buffer),
      .write_req(write_req),
      .write_line(write_line),
      .write_buffer(write_buffer),
      .write_grant(write_grant),
      .table_rsp_valid(table_rsp_valid),
      .read_rsp_valid(read_rsp_valid),
      .write_rsp_valid(write_rsp_valid),
      .rsp_err(rsp_err),
      .rsp_entry(rsp_entry),
      .rsp_buffer(rsp_buffer),
      .rsp_line(rsp_line),
      .wbb_valid(wbb_valid),
      .wbb_line(wbb_line),
      .wbb_busy(wbb_busy),
      .mem(mem)
  );

  // Tokens
  logic [NUM_TENANTS-1:0] tokens_ok;
  logic [NUM_TENANTS-1:0] tokens_rich;
  logic [NUM_TENANTS-1:0] tokens_ready;
  logic charge_valid;
  logic [TENANT_W-1:0] charge_tenant;
  logic refund_valid;
  logic [TENANT_W-1:0] refund_tenant;

  akm_mig_bucket u_bucket (
      .clk(clk),
      .rst_n(rst_n),
      .rate(cfg.cfg.mig_rate),
      .depth(cfg.cfg.mig_depth),
      .charge_valid(charge_valid),
      .charge_tenant(charge_tenant),
      .refund_valid(refund_valid),
      .refund_tenant(refund_tenant),
      .tokens_ok(tokens_ok),
      .tokens_rich(tokens_rich)
  );

  assign frame.tokens_ok = tokens_ready;

  // Bias flips
  logic flip_start;
  logic [TENANT_W-1:0] flip_start_tenant;
  logic [FLIP_PENDING-1:0] claim_valid;
  logic [FLIP_PENDING-1:0][PAGE_W-1:0] claim_page;
  logic [NUM_TENANTS-1:0] tenant_pending;
  logic alloc_last;

  akm_mig_flip u_flip (
      .clk(clk),
      .rst_n(rst_n),
      .bank_req_valid(flip_req_valid),
      .bank_req_page(flip_req_page),
      .bank_req_tenant(flip_req_tenant),
      .bank_req_ready(flip_req_ready),
      .bank_req_refused(flip_req_refused),
      .cmd_valid(flip_ctrl.cmd_valid),
      .cmd_page(flip_ctrl.cmd_page),
      .cmd_to_device(flip_ctrl.cmd_to_device),
      .cmd_tenant(flip_ctrl.cmd_tenant),
      .cmd_ready(flip_ctrl.cmd_ready),
      .cmd_done(flip_ctrl.cmd_done),
      .cmd_err(flip_ctrl.cmd_err),
      .slot_busy(slot_busy),
      .slot_page(slot_page),
      .alloc_last(alloc_last),
      .tokens_ok(tokens_ok),
      .start(flip_start),
      .start_tenant(flip_start_tenant),
      .busy(flip_busy),
      .hold(flip_hold),
      .page(flip_page),
      .tenant(flip_tenant),
      .dest(flip_dest),
      .claim_valid(claim_valid),
      .claim_page(claim_page),
      .tenant_pending(tenant_pending),
      .table_req(table_req[MIG_FLIP_SLOT]),
      .table_grant(table_grant[MIG_FLIP_SLOT]),
      .table_rsp_valid(table_rsp_valid[MIG_FLIP_SLOT]),
      .table_rsp_err(rsp_err),
      .table_rsp_entry(rsp_entry),
      .drain_valid(flip_ctrl.drain_valid),
      .drain_ready(flip_ctrl.drain_ready),
      .drain_page(flip_ctrl.drain_page),
      .drain_to_device(flip_ctrl.drain_to_device),
      .drain_done(flip_ctrl.drain_done),
      .commit_req(commit_req[MIG_FLIP_SLOT]),
      .commit_grant(commit_grant[MIG_FLIP_SLOT]),
      .commit_done(commit_done[MIG_FLIP_SLOT]),
      .commit_err(shootdown.write_err),
      .shoot_req(shoot_req[MIG_FLIP_SLOT]),
      .shoot_grant(shoot_grant[MIG_FLIP_SLOT]),
      .fault_req(fault_req[MIG_FLIP_SLOT]),
      .fault_grant(fault_grant[MIG_FLIP_SLOT]),
      .fence_valid(fence_valid),
      .wake(flip_wake),
      .wake_failed(flip_wake_failed),
      .wake_to_device(flip_wake_to_device)
  );

  // Operation starts and frame takes
  logic quota_drop_head;
  logic [TENANT_W-1:0] quota_drop_tenant;

  akm_mig_start u_start (
      .clk(clk),
      .rst_n(rst_n),
      .promote_enable(cfg.cfg.promote_enable),
      .demote_enable(cfg.cfg.demote_enable),
      .head_valid(cand.head_valid),
      .head_page(cand.head_page),
      .pop_valid(cand.pop_valid),
      .pop_tenant(cand.pop_tenant),
      .avail(frame.avail),
      .demote_valid(frame.demote_valid),
      .demote_ready(frame.demote_ready),
      .offer_frame(frame.demote_frame),
      .offer_page(frame.demote_page),
      .offer_tenant(frame.demote_tenant),
      .quota_wait(frame.quota_wait),
      .quota_drop(frame.quota_drop),
      .frame_take_valid(frame.take_valid),
      .frame_take_tenant(frame.take_tenant),
      .frame_take_page(frame.take_page),
      .frame_take_done(frame.take_done),
      .slot_busy(slot_busy),
      .slot_state(slot_state),
      .slot_demote(slot_demote),
      .slot_page(slot_page),
      .slot_tenant(slot_tenant),
      .tokens_ok(tokens_ok),
      .tokens_rich(tokens_rich),
      .drop_req(drop_req),
      .flip_start(flip_start),
      .flip_start_tenant(flip_start_tenant),
      .flip_busy(flip_busy),
      .flip_page(flip_page),
      .claim_valid(claim_valid),
      .claim_page(claim_page),
      .tenant_pending(tenant_pending),
      .alloc(alloc),
      .alloc_demote(alloc_demote),
      .alloc_page(alloc_page),
      .alloc_tenant(alloc_tenant),
      .alloc_frame(alloc_frame),
      .alloc_last(alloc_last),
      .charge_valid(charge_valid),
      .charge_tenant(charge_tenant),
      .tokens_ready(tokens_ready),
      .quota_drop_head(quota_drop_head),
      .quota_drop_tenant(quota_drop_tenant),
      .take_req(take_req),
      .take_grant(take_grant),
      .take_refused(take_refused),
      .take_done(take_done)
  );

  // Commits, shootdowns, drops, faults and frame returns
  akm_mig_retire u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .all_page(all_page),
      .all_tenant(all_tenant),
      .all_dest(all_dest),
      .all_demote(all_demote),
      .slot_frame(slot_frame),
      .commit_req(commit_req),
      .commit_grant(commit_grant),
      .commit_done(commit_done),
      .shoot_req(shoot_req),
      .shoot_grant(shoot_grant),
      .table_read_busy(table_read_busy),
      .table_read_line(table_read_line),
      .table_read_start(table_read_start),
      .table_start_line(table_start_line),
      .table_read_hold(table_read_hold),
      .table_write_busy(table_write_busy),
      .table_write_line(table_write_line),
      .drop_req(drop_req),
      .slot_drop(slot_drop),
      .drop_grant(drop_grant),
      .refund_valid(refund_valid),
      .refund_tenant(refund_tenant),
      .fault_req(fault_req),
      .fault_grant(fault_grant),
      .quota_drop_head(quota_drop_head),
      .quota_drop_tenant(quota_drop_tenant),
      .quota_drop_page(cand.head_page[quota_drop_tenant]),
      .drop_valid(cand.drop_valid),
      .drop_tenant(cand.drop_tenant),
      .drop_page(cand.drop_page),
      .free_req(free_req),
      .free_grant(free_grant),
      .free_valid(frame.free_valid),
      .free_ready(frame.free_ready),
      .free_frame(frame.free_frame),
      .free_tenant(frame.free_tenant),
      .shootdown(shootdown),
      .fault(fault),
      .stat(stat)
  );

  // Epoch drain: one flip serves every slot waiting when it happens
  akm_epoch_state_e epoch_state;
  logic [$clog2(EPOCH_SETTLE+1)-1:0] settle;
  logic old_busy;

  always_comb begin
    old_busy = 1'b0;
    for (int lane = 0; lane < int'(NUM_BANKS); lane++) begin
      old_busy = old_busy || epoch_busy[lane][!epoch];
    end
  end

  assign epoch_flip = (epoch_state == EPOCH_IDLE) ? drain_req : '0;
  assign drain_done = (epoch_state == EPOCH_WAITING) && !old_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_state <= EPOCH_IDLE;
      epoch <= 1'b0;
      settle <= '0;
    end else begin
      unique case (epoch_state)
        EPOCH_IDLE: begin
          if (drain_req != '0) begin
            epoch <= !epoch;
            settle <= ($clog2(EPOCH_SETTLE + 1))'(EPOCH_SETTLE);
            epoch_state <= EPOCH_SETTLING;
          end
        end
        EPOCH_SETTLING: begin
          settle <= settle - 1'b1;
          if (settle == ($clog2(EPOCH_SETTLE + 1))'(1)) begin
            epoch_state <= EPOCH_WAITING;
          end
        end
        EPOCH_WAITING: begin
          if (!old_busy) begin
            epoch_state <= EPOCH_IDLE;
          end
        end
        default: epoch_state <= EPOCH_IDLE;
      endcase
    end
  end

  // Wake two cycles after the event, once every answer that saw the old
  // state has reached its lane
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_delay <= 1'b0;
      wake <= 1'b0;
    end else begin
      wake_delay <= |wake_event;
      wake <= wake_delay;
    end
  end

endmodule
