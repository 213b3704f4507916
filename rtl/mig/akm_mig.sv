// Migration engine: promotions from the candidate queue, demotions from the
// CLOCK hand, bias flips, and the lanes' view of pages in flight.
// Seven slots copy pages (six promote, one demotes) and the eighth flips a
// page's bias. They share one memory source, the table-write and shootdown
// port and the frame port. A new operation starts at most every other cycle,
// so the per-tenant eligibility kept in flops always includes the previous
// start.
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
  localparam int unsigned COUNT_W = $clog2(OPS + 1);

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
  logic fence_valid;
  logic flip_wake;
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
  logic [MIG_SLOTS-1:0] commit_ready;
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

  assign slot_busy = {OPS{1'b1}} & ~{
      slot_state[6] == SLOT_IDLE,
      slot_state[5] == SLOT_IDLE,
      slot_state[4] == SLOT_IDLE,
      slot_state[3] == SLOT_IDLE,
      slot_state[2] == SLOT_IDLE,
      slot_state[1] == SLOT_IDLE,
      slot_state[0] == SLOT_IDLE
  };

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
      .tokens_ok(tokens_ok)
  );

  assign frame.tokens_ok = tokens_ok;

  // Bias flips
  logic flip_start;
  logic alloc_last;

  akm_mig_flip u_flip (
      .clk(clk),
      .rst_n(rst_n),
      .bank_req_valid(flip_req_valid),
      .bank_req_page(flip_req_page),
      .bank_req_tenant(flip_req_tenant),
      .bank_req_ready(flip_req_ready),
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
      .busy(flip_busy),
      .hold(flip_hold),
      .page(flip_page),
      .tenant(flip_tenant),
      .dest(flip_dest),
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
      .wake(flip_wake)
  );

  // Per-tenant state of the slots, kept in flops
  logic [NUM_TENANTS-1:0] under_cap;
  logic [NUM_TENANTS-1:0] taking;
  logic [NUM_TENANTS-1:0] eligible;
  logic [NUM_TENANTS-1:0] frame_wait;
  logic promote_slot_free;
  logic [MIG_SLOT_W-1:0] promote_slot;

  always_comb begin
    promote_slot_free = 1'b0;
    promote_slot = '0;
    for (int index = int'(PROMOTE_SLOTS) - 1; index >= 0; index--) begin
      if (!slot_busy[index]) begin
        promote_slot_free = 1'b1;
        promote_slot = MIG_SLOT_W'(index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      under_cap <= '0;
      taking <= '0;
      eligible <= '0;
      frame_wait <= '0;
    end else begin
      for (int tenant = 0; tenant < int'(NUM_TENANTS); tenant++) begin
        logic [COUNT_W-1:0] count;
        logic before_frame;
        logic waits_frame;
        logic head_ready;
        count = '0;
        before_frame = 1'b0;
        waits_frame = 1'b0;
        for (int index = 0; index < int'(OPS); index++) begin
          if (slot_busy[index] && (slot_tenant[index] == TENANT_W'(tenant))) begin
            count = count + 1'b1;
            if (!slot_demote[index] && ((slot_state[index] == SLOT_CHECK) ||
                (slot_state[index] == SLOT_READ) || (slot_state[index] == SLOT_TAKE) ||
                (slot_state[index] == SLOT_TAKE_WAIT))) begin
              before_frame = 1'b1;
            end
            if (slot_state[index] == SLOT_TAKE) begin
              waits_frame = 1'b1;
            end
          end
        end
        // One promotion per tenant waits for its frame at a time, so a frame
        // offered to the tenant is still free for it when the take is made.
        // A head whose page has a flip waiting or running stays queued until
        // the flip ends, so a stream of copies cannot keep the flip out.
        head_ready = cand.head_valid[tenant] && cfg.cfg.promote_enable &&
            (count < COUNT_W'(TENANT_CAP)) && tokens_ok[tenant] && !before_frame &&
            promote_slot_free && !(flip_busy && (cand.head_page[tenant] == flip_page));
        under_cap[tenant] <= (count < COUNT_W'(TENANT_CAP));
        taking[tenant] <= waits_frame;
        eligible[tenant] <= head_ready && frame.avail[tenant];
        frame_wait[tenant] <= (head_ready || waits_frame) && !frame.avail[tenant];
      end
    end
  end

  assign frame.quota_wait = frame_wait;

  // Round robin over the tenants with an eligible head
  logic [TENANT_W-1:0] pick_pointer;
  logic [NUM_TENANTS-1:0] pick_request;
  logic pick_any;
  logic [TENANT_W-1:0] pick_tenant;
  logic demote_take;
  logic promote_take;

  assign pick_request = eligible & cand.head_valid;

  always_comb begin
    logic upper_found;
    logic [TENANT_W-1:0] upper;
    logic [TENANT_W-1:0] lower;
    upper_found = 1'b0;
    pick_any = 1'b0;
    upper = '0;
    lower = '0;
    for (int tenant = int'(NUM_TENANTS) - 1; tenant >= 0; tenant--) begin
      if (pick_request[tenant]) begin
        pick_any = 1'b1;
        lower = TENANT_W'(tenant);
        if (TENANT_W'(tenant) >= pick_pointer) begin
          upper_found = 1'b1;
          upper = TENANT_W'(tenant);
        end
      end
    end
    pick_tenant = upper_found ? upper : lower;
  end

  // Flips, demotions and promotions start in different cycles, never back to
  // back, and a flip goes first
  assign frame.demote_ready = cfg.cfg.demote_enable && !slot_busy[MIG_DEMOTE_SLOT] &&
      !alloc_last && !flip_start && tokens_ok[frame.demote_tenant] &&
      under_cap[frame.demote_tenant] && !(flip_busy && (frame.demote_page == flip_page));
  assign demote_take = frame.demote_valid && frame.demote_ready;

  // Candidates the allocator gave up on
  logic [NUM_TENANTS-1:0] quota_drop_pending;
  logic quota_drop_any;
  logic [TENANT_W-1:0] quota_drop_tenant;
  logic quota_drop_head;
  logic [OPS-1:0] quota_drop_slot;
  logic quota_drop_act;

  always_comb begin
    quota_drop_any = 1'b0;
    quota_drop_tenant = '0;
    for (int tenant = int'(NUM_TENANTS) - 1; tenant >= 0; tenant--) begin
      if (quota_drop_pending[tenant]) begin
        quota_drop_any = 1'b1;
        quota_drop_tenant = TENANT_W'(tenant);
      end
    end
    quota_drop_slot = '0;
    for (int index = 0; index < int'(PROMOTE_SLOTS); index++) begin
      quota_drop_slot[index] = quota_drop_any && frame_wait[quota_drop_tenant] &&
          (slot_state[index] == SLOT_TAKE) && (slot_tenant[index] == quota_drop_tenant);
    end
    quota_drop_head = quota_drop_any && frame_wait[quota_drop_tenant] &&
        !taking[quota_drop_tenant] && cand.head_valid[quota_drop_tenant] &&
        (drop_req == '0) && !alloc_last && !demote_take;
  end

  // The head is dropped only while we still report it waiting for a frame
  assign quota_drop_act = quota_drop_head || (quota_drop_slot != '0) ||
      (quota_drop_any && !frame_wait[quota_drop_tenant]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quota_drop_pending <= '0;
    end else begin
      for (int tenant = 0; tenant < int'(NUM_TENANTS); tenant++) begin
        if (frame.quota_drop[tenant]) begin
          quota_drop_pending[tenant] <= 1'b1;
        end else if (quota_drop_act && (quota_drop_tenant == TENANT_W'(tenant))) begin
          quota_drop_pending[tenant] <= 1'b0;
        end
      end
    end
  end

  assign promote_take = pick_any && promote_slot_free && !alloc_last && !flip_start &&
      !demote_take && !quota_drop_head;

  always_comb begin
    alloc = '0;
    alloc_demote = demote_take;
    alloc_page = demote_take ? frame.demote_page : cand.head_page[pick_tenant];
    alloc_tenant = demote_take ? frame.demote_tenant : pick_tenant;
    alloc_frame = demote_take ? frame.demote_frame : '0;
    if (demote_take) begin
      alloc[MIG_DEMOTE_SLOT] = 1'b1;
    end else if (promote_take) begin
      alloc[promote_slot] = 1'b1;
    end
  end

  assign cand.pop_valid = (promote_take || quota_drop_head) && rst_n;
  assign cand.pop_tenant = quota_drop_head ? quota_drop_tenant : pick_tenant;
  assign charge_valid = flip_start || demote_take || promote_take;
  assign charge_tenant = flip_start ? flip_tenant : alloc_tenant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_last   <= 1'b0;
      pick_pointer <= '0;
    end else begin
      alloc_last <= flip_start || demote_take || promote_take || quota_drop_head;
      if (promote_take) begin
        pick_pointer <= pick_tenant + 1'b1;
      end
    end
  end

  // Frame takes, one at a time
  logic take_busy;
  logic [MIG_SLOT_W-1:0] take_slot;
  logic [OPS-1:0] take_ready;
  logic take_any;
  logic [MIG_SLOT_W-1:0] take_index;

  always_comb begin
    take_any   = 1'b0;
    take_index = '0;
    for (int index = int'(OPS) - 1; index >= 0; index--) begin
      take_ready[index] = take_req[index] && frame.avail[slot_tenant[index]] &&
          !quota_drop_slot[index];
      if (take_ready[index]) begin
        take_any   = 1'b1;
        take_index = MIG_SLOT_W'(index);
      end
    end
    take_grant = '0;
    take_grant[take_index] = take_any && !take_busy;
    take_refused = quota_drop_slot;
    take_done = '0;
    take_done[take_slot] = take_busy && frame.take_done;
  end

  assign frame.take_valid  = take_any && !take_busy;
  assign frame.take_tenant = slot_tenant[take_index];
  assign frame.take_page   = slot_page[take_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_busy <= 1'b0;
      take_slot <= '0;
    end else if (frame.take_valid) begin
      take_busy <= 1'b1;
      take_slot <= take_index;
    end else if (frame.take_done) begin
      take_busy <= 1'b0;
    end
  end

  // Remap table writes and shootdowns
  logic commit_busy;
  logic commit_sending;
  logic [MIG_SLOT_W-1:0] commit_slot;
  logic commit_any;
  logic [MIG_SLOT_W-1:0] commit_index;
  logic shoot_busy;
  logic [MIG_SLOT_W-1:0] shoot_slot;
  logic shoot_any;
  logic [MIG_SLOT_W-1:0] shoot_index;

  // A commit waits while a table read of its line is out or granted in this
  // cycle, and a table read waits on the commit write in turn, so the remap
  // table line never has two of the engine's accesses in flight
  always_comb begin
    for (int index = 0; index < int'(MIG_SLOTS); index++) begin
      logic [TABLE_LINE_W-1:0] line;
      line = all_page[index][PAGE_W-1-:TABLE_LINE_W];
      commit_ready[index] = commit_req[index] &&
          !(table_read_busy && (line == table_read_line)) &&
          !(table_read_start && (line == table_start_line));
    end
  end

  assign table_write_busy = commit_busy;
  assign table_write_line = all_page[commit_slot][PAGE_W-1-:TABLE_LINE_W];

  always_comb begin
    commit_any = 1'b0;
    commit_index = '0;
    shoot_any = 1'b0;
    shoot_index = '0;
    for (int index = int'(MIG_SLOTS) - 1; index >= 0; index--) begin
      if (commit_ready[index]) begin
        commit_any   = 1'b1;
        commit_index = MIG_SLOT_W'(index);
      end
      if (shoot_req[index]) begin
        shoot_any   = 1'b1;
        shoot_index = MIG_SLOT_W'(index);
      end
    end
    commit_grant = '0;
    commit_grant[commit_index] = commit_any && !commit_busy;
    commit_done = '0;
    commit_done[commit_slot] = commit_busy && shootdown.write_done;
    shoot_grant = '0;
    shoot_grant[shoot_slot] = shoot_busy && shootdown.shoot_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_busy <= 1'b0;
      commit_sending <= 1'b0;
      commit_slot <= '0;
      shoot_busy <= 1'b0;
      shoot_slot <= '0;
    end else begin
      if (commit_any && !commit_busy) begin
        commit_busy <= 1'b1;
        commit_sending <= 1'b1;
        commit_slot <= commit_index;
      end else if (shootdown.write_done) begin
        commit_busy <= 1'b0;
      end
      if (commit_sending && shootdown.write_ready) begin
        commit_sending <= 1'b0;
      end
      if (shoot_any && !shoot_busy) begin
        shoot_busy <= 1'b1;
        shoot_slot <= shoot_index;
      end else if (shoot_busy && shootdown.shoot_ready) begin
        shoot_busy <= 1'b0;
      end
    end
  end

  assign shootdown.write_valid = commit_sending && rst_n;
  assign shootdown.write_page  = all_page[commit_slot];
  assign shootdown.write_entry = all_dest[commit_slot];
  assign shootdown.shoot_valid = shoot_busy && rst_n;
  assign shootdown.shoot_page  = all_page[shoot_slot];

  // Drops, refunds and faults, one of each per cycle
  logic drop_any;
  logic [MIG_SLOT_W-1:0] drop_index;
  logic fault_any;
  logic [MIG_SLOT_W-1:0] fault_index;

  always_comb begin
    drop_any = 1'b0;
    drop_index = '0;
    fault_any = 1'b0;
    fault_index = '0;
    for (int index = int'(OPS) - 1; index >= 0; index--) begin
      if (drop_req[index]) begin
        drop_any   = 1'b1;
        drop_index = MIG_SLOT_W'(index);
      end
    end
    for (int index = int'(MIG_SLOTS) - 1; index >= 0; index--) begin
      if (fault_req[index]) begin
        fault_any   = 1'b1;
        fault_index = MIG_SLOT_W'(index);
      end
    end
    drop_grant = '0;
    drop_grant[drop_index] = drop_any;
    fault_grant = '0;
    fault_grant[fault_index] = fault_any;
  end

  assign refund_valid  = drop_any && slot_drop[drop_index].refund;
  assign refund_tenant = slot_tenant[drop_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand.drop_valid <= 1'b0;
      cand.drop_tenant <= '0;
      cand.drop_page <= '0;
      stat.mig_dropped <= 1'b0;
      fault.valid <= 1'b0;
      fault.fault <= '0;
    end else begin
      if (quota_drop_head) begin
        cand.drop_valid  <= 1'b1;
        cand.drop_tenant <= quota_drop_tenant;
        cand.drop_page   <= cand.head_page[quota_drop_tenant];
        stat.mig_dropped <= 1'b1;
      end else begin
        cand.drop_valid  <= drop_any && slot_drop[drop_index].report;
        cand.drop_tenant <= slot_tenant[drop_index];
        cand.drop_page   <= slot_page[drop_index];
        stat.mig_dropped <= drop_any && slot_drop[drop_index].count;
      end
      fault.valid <= fault_any;
      fault.fault.kind <= (fault_index == MIG_SLOT_W'(MIG_FLIP_SLOT)) ? FLT_FLIP_ERR : FLT_COPY_ERR;
      fault.fault.source <= FSRC_MIG;
      fault.fault.tenant <= all_tenant[fault_index];
      fault.fault.line <= {all_page[fault_index], LINE_IN_PAGE_W'(0)};
    end
  end

  // Commits counted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.promoted <= 1'b0;
      stat.promoted_tenant <= '0;
      stat.demoted <= 1'b0;
      stat.demoted_tenant <= '0;
    end else begin
      stat.promoted <= shoot_busy && shootdown.shoot_ready && !all_demote[shoot_slot] &&
          (shoot_slot != MIG_SLOT_W'(MIG_FLIP_SLOT));
      stat.promoted_tenant <= all_tenant[shoot_slot];
      stat.demoted <= shoot_busy && shootdown.shoot_ready && all_demote[shoot_slot];
      stat.demoted_tenant <= all_tenant[shoot_slot];
    end
  end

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

  // Frames returned
  logic free_busy;
  logic [MIG_SLOT_W-1:0] free_slot;
  logic free_any;
  logic [MIG_SLOT_W-1:0] free_index;

  always_comb begin
    free_any   = 1'b0;
    free_index = '0;
    for (int index = int'(OPS) - 1; index >= 0; index--) begin
      if (free_req[index]) begin
        free_any   = 1'b1;
        free_index = MIG_SLOT_W'(index);
      end
    end
    free_grant = '0;
    free_grant[free_slot] = free_busy && frame.free_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_busy <= 1'b0;
      free_slot <= '0;
    end else if (!free_busy && free_any) begin
      free_busy <= 1'b1;
      free_slot <= free_index;
    end else if (free_busy && frame.free_ready) begin
      free_busy <= 1'b0;
    end
  end

  assign frame.free_valid  = free_busy;
  assign frame.free_frame  = slot_frame[free_slot];
  assign frame.free_tenant = slot_tenant[free_slot];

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
