// Formal harness for the flip fence of one bank: the S2 page compare and
// stage registers (akm_bank_stages) in front of the S3 decision
// (akm_bank_decide). Trackers, replay entries, the write-back buffer and the
// data stages are free inputs, and so is the op that enters S1. The fence is
// a free input too, or with FROM_FLIP it comes from the migration engine's
// flip slot (akm_mig_flip), whose own inputs are all free.
module akm_fence_formal
  import akm_pkg::*;
  import akm_bank_pkg::*;
  import akm_mig_pkg::*;
#(
    parameter bit FROM_FLIP = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                                      free_fence_valid,
    input logic             [PAGE_W-1:0]             free_fence_page,
    input akm_pipe_op_t                              s0,
    input akm_payload_t                              s0_payload,
    input logic             [NUM_TENANTS-1:0][BANK_WAYS-1:0] way_mask,
    input logic             [LINE_ADDR_W-1:0]        flush_lo,
    input logic             [LINE_ADDR_W-1:0]        flush_hi,

    input logic [TRACKERS-1:0][$bits(akm_trk_entry_t)-1:0] trk_bits,
    input logic [TRACKERS-1:0]                             trk_lookup_match,
    input akm_payload_t                                    fill_payload,
    input logic [DATA_W-1:0]                               fill_buffer_data,
    input logic                                            tenant_free_any,
    input logic [TRACKER_W-1:0]                            tenant_free_idx,
    input logic                                            special_free_any,
    input logic [TRACKER_W-1:0]                            special_free_idx,
    input logic                                            quota_ok,
    input logic                                            snoop_room,

    input logic                      rq_insert_valid,
    input logic [      REPLAY_W-1:0] rq_free_idx,
    input logic [REPLAY_ENTRIES-1:0] rq_lookup_match,
    input logic [REPLAY_ENTRIES-1:0] rq_valid,
    input logic [REPLAY_ENTRIES-1:0] rq_has_next,
    input logic [REPLAY_ENTRIES-1:0] rq_prev_valid,
    input akm_payload_t              rq_payload,
    input akm_payload_t              park_payload,

    input logic [2:0]                  wbb_lookup_hit,
    input logic [2:0][WBB_W-1:0]       wbb_lookup_idx,
    input logic [WBB_ENTRIES-1:0]      wbb_valid,
    input logic [WBB_ENTRIES-1:0]      wbb_writable,
    input logic [WBB_ENTRIES-1:0]      wbb_has_data,
    input logic [WBB_ENTRIES-1:0]      wbb_hold,
    input logic                        wbb_free_any,
    input logic                        wbb_free_shared,
    input logic [WBB_ENTRIES-1:0]      wbb_acked,
    input logic [WBB_ENTRIES-1:0]      wbb_fault_wait,
    input logic                        buffer_starved,
    input logic [WBB_W-1:0]            wbb_free_idx,
    input logic [DATA_W-1:0]           wbb_read_data,

    input logic       data_busy,
    input logic [1:0] data_busy_group,
    input logic       flip_req_busy,

    input logic             [NUM_BANKS-1:0]               bank_req_valid,
    input logic             [NUM_BANKS-1:0][  PAGE_W-1:0] bank_req_page,
    input logic             [NUM_BANKS-1:0][TENANT_W-1:0] bank_req_tenant,
    input logic                                           cmd_valid,
    input logic             [   PAGE_W-1:0]               cmd_page,
    input logic                                           cmd_to_device,
    input logic             [ TENANT_W-1:0]               cmd_tenant,
    input logic             [      OPS-1:0]               slot_busy,
    input logic             [      OPS-1:0][  PAGE_W-1:0] slot_page,
    input logic                                           alloc_last,
    input logic             [NUM_TENANTS-1:0]             tokens_ok,
    input logic                                           table_grant,
    input logic                                           table_rsp_valid,
    input logic                                           table_rsp_err,
    input akm_remap_entry_t                               table_rsp_entry,
    input logic                                           drain_ready,
    input logic                                           drain_done,
    input logic                                           commit_grant,
    input logic                                           commit_done,
    input logic                                           commit_err,
    input logic                                           shoot_grant,
    input logic                                           fault_grant
);

  // Fence source
  logic fence_valid;
  logic [PAGE_W-1:0] fence_page;
  logic flip_start;
  logic flip_busy;
  logic flip_wake;
  logic [PAGE_W-1:0] flip_page;

  if (FROM_FLIP) begin : g_flip
    akm_mig_flip u_flip (
        .clk(clk),
        .rst_n(rst_n),
        .bank_req_valid(bank_req_valid),
        .bank_req_page(bank_req_page),
        .bank_req_tenant(bank_req_tenant),
        .bank_req_ready(),
        .bank_req_refused(),
        .cmd_valid(cmd_valid),
        .cmd_page(cmd_page),
        .cmd_to_device(cmd_to_device),
        .cmd_tenant(cmd_tenant),
        .cmd_ready(),
        .cmd_done(),
        .cmd_err(),
        .slot_busy(slot_busy),
        .slot_page(slot_page),
        .alloc_last(alloc_last),
        .tokens_ok(tokens_ok),
        .start(flip_start),
        .start_tenant(),
        .busy(flip_busy),
        .hold(),
        .page(flip_page),
        .tenant(),
        .dest(),
        .claim_valid(),
        .claim_page(),
        .tenant_pending(),
        .table_req(),
        .table_grant(table_grant),
        .table_rsp_valid(table_rsp_valid),
        .table_rsp_err(table_rsp_err),
        .table_rsp_entry(table_rsp_entry),
        .drain_valid(),
        .drain_ready(drain_ready),
        .drain_page(),
        .drain_to_device(),
        .drain_done(drain_done),
        .commit_req(),
        .commit_grant(commit_grant),
        .commit_done(commit_done),
        .commit_err(commit_err),
        .shoot_req(),
        .shoot_grant(shoot_grant),
        .fault_req(),
        .fault_grant(fault_grant),
        .fence_valid(fence_valid),
        .wake(flip_wake),
        .wake_failed(),
        .wake_to_device()
    );

    // The banks take the flip slot's page as the fence page, as in akm_mig
    assign fence_page = flip_page;
  end else begin : g_free
    assign fence_valid = free_fence_valid;
    assign fence_page = free_fence_page;
    assign flip_start = 1'b0;
    assign flip_busy = 1'b0;
    assign flip_wake = 1'b0;
    assign flip_page = '0;
  end

  akm_trk_entry_t trk_entry[TRACKERS];
  logic wbb_lookup_hit_each[3];
  logic [WBB_W-1:0] wbb_lookup_idx_each[3];

  for (genvar index = 0; index < TRACKERS; index++) begin : g_trk
    assign trk_entry[index] = trk_bits[index];
  end

  for (genvar index = 0; index < 3; index++) begin : g_wbb
    assign wbb_lookup_hit_each[index] = wbb_lookup_hit[index];
    assign wbb_lookup_idx_each[index] = wbb_lookup_idx[index];
  end

  akm_pipe_op_t s1;
  akm_pipe_op_t s2;
  akm_pipe_op_t s3;
  akm_lookup_t s3_lookup;
  akm_tag_set_t s3_tag_base;
  akm_sf_set_t s3_sf_base;
  logic s3_fenced_q;
  akm_payload_t s3_payload;
  logic s3_fill_arrived_q;
  logic s3_wbb_ready_q;
  logic trk_hit;
  logic [TRACKER_W-1:0] trk_idx;
  logic tail_valid;
  logic [REPLAY_W-1:0] tail_idx;
  logic wbb_hit[3];
  logic [WBB_W-1:0] wbb_idx[3];
  logic wbb_ok[3];
  akm_decision_t decision;

  akm_bank_stages #(
      .BANK_ID(0)
  ) u_stages (
      .clk(clk),
      .rst_n(rst_n),
      .way_mask(way_mask),
      .flush_lo(flush_lo),
      .flush_hi(flush_hi),
      .fence_valid(fence_valid),
      .fence_page(fence_page),
      .init_done(),
      .s0(s0),
      .s0_payload(s0_payload),
      .s1(s1),
      .s2(s2),
      .s3(s3),
      .s3_lookup(s3_lookup),
      .s3_tag_base(s3_tag_base),
      .s3_sf_base(s3_sf_base),
      .s3_after_same_set(),
      .s3_fenced_q(s3_fenced_q),
      .s3_payload(s3_payload),
      .s3_fill_data(),
      .s3_fill_arrived_q(s3_fill_arrived_q),
      .s3_wbb_ready_q(s3_wbb_ready_q),
      .tag_new(decision.tag_new),
      .sf_new(decision.sf_new),
      .trk_alloc_valid(decision.trk_alloc_valid),
      .trk_alloc_idx(decision.trk_alloc_idx),
      .trk_alloc_line(decision.trk_alloc_entry.line),
      .trk_free_valid(decision.trk_free_valid),
      .trk_free_idx(decision.trk_free_idx),
      .rq_insert_valid(rq_insert_valid),
      .rq_free_idx(rq_free_idx),
      .claim_alloc_valid(decision.claim.valid && decision.claim.allocate),
      .claim_idx(decision.claim.idx),
      .claim_line(decision.claim.line),
      .trk_lookup_match(trk_lookup_match),
      .trk_entry(trk_entry),
      .fill_payload(fill_payload),
      .fill_buffer_data(fill_buffer_data),
      .trk_hit(trk_hit),
      .trk_idx(trk_idx),
      .rq_lookup_match(rq_lookup_match),
      .rq_valid(rq_valid),
      .rq_has_next(rq_has_next),
      .rq_payload(rq_payload),
      .park_payload(park_payload),
      .tail_valid(tail_valid),
      .tail_idx(tail_idx),
      .wbb_lookup_line(),
      .wbb_lookup_hit(wbb_lookup_hit_each),
      .wbb_lookup_idx(wbb_lookup_idx_each),
      .wbb_valid(wbb_valid),
      .wbb_writable(wbb_writable),
      .wbb_has_data(wbb_has_data),
      .wbb_hold(wbb_hold),
      .wbb_free_any(wbb_free_shared),
      .wbb_read_data(wbb_read_data),
      .s2_wbb_read(),
      .s2_wbb_idx(),
      .wbb_hit(wbb_hit),
      .wbb_idx(wbb_idx),
      .wbb_ok(wbb_ok)
  );

  akm_bank_decide #(
      .BANK_ID(0)
  ) u_decide (
      .op(s3),
      .be(s3_payload.be),
      .lookup(s3_lookup),
      .tag_cur(s3_tag_base),
      .sf_cur(s3_sf_base),
      .trk_hit(trk_hit),
      .trk_idx(trk_idx),
      .trk_entry(trk_entry),
      .fill_arrived_q(s3_fill_arrived_q),
      .wbb_fill_ready_q(s3_wbb_ready_q),
      .tenant_free_any(tenant_free_any),
      .tenant_free_idx(tenant_free_idx),
      .special_free_any(special_free_any),
      .special_free_idx(special_free_idx),
      .quota_ok(quota_ok),
      .snoop_room(snoop_room),
      .rq_prev_valid(rq_prev_valid),
      .tail_valid(tail_valid),
      .tail_idx(tail_idx),
      .wbb_hit(wbb_hit),
      .wbb_idx(wbb_idx),
      .wbb_ok(wbb_ok),
      .wbb_has_data(wbb_has_data),
      .wbb_hold(wbb_hold),
      .wbb_acked(wbb_acked),
      .wbb_fault_wait(wbb_fault_wait),
      .buffer_starved(buffer_starved),
      .wbb_free_any(wbb_free_any),
      .wbb_free_idx(wbb_free_idx),
      .data_busy(data_busy),
      .data_busy_group(data_busy_group),
      .fenced(s3_fenced_q),
      .flip_req_busy(flip_req_busy),
      .decision(decision),
      .mshr_wait(),
      .entry_short()
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Only a host request comes back from the park array, so only a host
  // request carries the failed flip
  always_comb begin
    if (rst_n) begin
      assume (!(s0.valid && s0.park_failed) || is_host_access_op(s0.ctl.op));
    end
  end

  // The fence as it stood when the op in S3 was in S2
  logic fence_before;
  logic [PAGE_W-1:0] fence_page_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_before <= 1'b0;
      fence_page_before <= '0;
    end else begin
      fence_before <= fence_valid;
      fence_page_before <= fence_page;
    end
  end

  // A device read that misses, or a device write that misses or finds the
  // line shared, as the decision sees the line
  logic device_miss;
  logic under_fence;
  logic passed;

  assign device_miss = s3.valid && (s3.kind == PIPE_REQUEST) && !s3.fill &&
      (((s3.ctl.op == OP_DEV_RD) && !s3_lookup.hit) ||
       ((s3.ctl.op == OP_DEV_WR) &&
        (!s3_lookup.hit || (s3_tag_base.way[s3_lookup.hit_way].state == MESI_S))));
  assign under_fence = fence_before && (page_of(s3.ctl.line) == fence_page_before);
  assign passed = decision.done || !decision.wait_now || decision.trk_alloc_valid ||
      decision.claim.valid || decision.action.data_read || decision.action.data_write ||
      decision.action.rd_rsp || decision.action.wr_rsp;

  // Helpers: the stage registers carry the op and the fence match of S2
  always_comb begin
    if (rst_n) begin
      s1_failed_host : assert (!(s1.valid && s1.park_failed) || is_host_access_op(s1.ctl.op));
      s2_failed_host : assert (!(s2.valid && s2.park_failed) || is_host_access_op(s2.ctl.op));
      s3_failed_host : assert (!(s3.valid && s3.park_failed) || is_host_access_op(s3.ctl.op));
      fence_match_held : assert (s3_fenced_q == under_fence);
    end
  end

  always_comb begin
    if (rst_n) begin
      fenced_device_miss_waits : assert (!(device_miss && under_fence) || !passed);
      fenced_wait_is_flip :
      assert (!(device_miss && under_fence && !s3.replay && !tail_valid && !data_busy &&
                !trk_hit) || (decision.wait_kind == WAIT_FLIP));
    end
  end

  always_comb begin
    if (rst_n) begin
      fenced_miss_reached : cover (device_miss && under_fence);
    end
  end

  // Flips as the flip slot's start and wake show them
  // A flip is open from the cycle after its start up to the cycle before its
  // wake. These properties speak of that interval and the flip's page, not of
  // the fence wires.
  if (FROM_FLIP) begin : g_flip_checks
    logic flip_open;
    logic open_now;
    logic open_before;
    logic [PAGE_W-1:0] open_page_before;
    logic flipped_miss;

    assign open_now = flip_open && !flip_wake;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flip_open <= 1'b0;
        open_before <= 1'b0;
        open_page_before <= '0;
      end else begin
        if (flip_start) begin
          flip_open <= 1'b1;
        end else if (flip_wake) begin
          flip_open <= 1'b0;
        end
        open_before <= open_now;
        open_page_before <= flip_page;
      end
    end

    assign flipped_miss = device_miss && open_before &&
        (page_of(s3.ctl.line) == open_page_before);

    always_comb begin
      if (rst_n) begin
        flip_fence_up : assert (fence_valid == open_now);
        flip_wake_open : assert (!flip_wake || flip_open);
        flip_start_closed : assert (!flip_start || !flip_open);
        flip_device_miss_waits : assert (!flipped_miss || !passed);
      end
    end

    always_comb begin
      if (rst_n) begin
        flipped_miss_reached : cover (flipped_miss);
      end
    end

    // Helpers: the flip slot is in a known state, busy exactly while open
    always_comb begin
      if (rst_n) begin
        flip_state_known : assert (g_flip.u_flip.state <= FLIP_END);
        flip_open_busy : assert (flip_open == flip_busy);
        flip_open_before : assert (!open_before || fence_before);
      end
    end
  end

endmodule
