// Tag, snoop-filter and data pipeline of one bank, six stages with one op
// entering per cycle. S0 picks the op, S1 reads the tag and filter sets, S2
// compares the ways, trackers, replay entries and buffer lines, and S3 decides
// and writes the sets. S4 and S5 use the data array and answer, and an op
// that cannot finish in one pass waits in the replay queue or its tracker.
module akm_bank_pipe
  import akm_pkg::*;
  import akm_bank_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_TENANTS-1:0][   BANK_WAYS-1:0] way_mask,
    input logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] mshr_min,
    input logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] mshr_max,
    input logic [LINE_ADDR_W-1:0]                   flush_lo,
    input logic [LINE_ADDR_W-1:0]                   flush_hi,

    output logic init_done,

    input  logic          req_valid,
    output logic          req_ready,
    input  akm_line_req_t req,

    input  logic                              goack_valid,
    input  logic            [LINE_ADDR_W-1:0] goack_line,
    output logic                              goack_take,
    input  logic                              snoop_done_valid,
    input  akm_snoop_done_t                   snoop_done,
    output logic                              snoop_done_take,

    input  logic            [$clog2(GRANT_DEPTH+1)-1:0] grant_count,
    output logic                                        grant_push,
    output akm_host_grant_t                             grant,

    output logic        [NUM_DEV_PORTS-1:0] rd_valid,
    output akm_rd_rsp_t                     rd_rsp,
    output logic        [NUM_DEV_PORTS-1:0] wr_valid,
    output akm_wr_rsp_t                     wr_rsp,

    input  logic [NUM_TENANTS-1:0] lane_busy,
    output logic                   fill_req_valid,
    output logic [     MSHR_W-1:0] fill_req_idx,
    output logic [LINE_ADDR_W-1:0] fill_req_line,
    output logic [   TENANT_W-1:0] fill_req_tenant,
    output logic                   fill_req_bias_only,
    input  logic                   fill_req_take,

    output logic                   wb_issue_valid,
    output logic [      WBB_W-1:0] wb_issue_idx,
    output logic [LINE_ADDR_W-1:0] wb_issue_line,
    output logic [   TENANT_W-1:0] wb_issue_tenant,
    input  logic                   wb_issue_take,
    output logic [     DATA_W-1:0] wbb_read_data,

    input logic          lane_rsp_valid,
    input akm_lane_rsp_t lane_rsp,

    output logic         snoop_req_valid,
    output akm_d2h_snp_t snoop_req,
    input  logic         snoop_req_take,

    output logic                stat_hit,
    output logic                stat_miss,
    output logic [TENANT_W-1:0] stat_tenant,
    output logic                probe_done_now,
    output logic                probe_done_ack,

    output logic       fault_valid,
    output akm_fault_t fault,

    input  logic                   wbb_query_valid,
    input  logic [LINE_ADDR_W-1:0] wbb_query_line,
    output logic                   wbb_query_busy,

    input  logic                   fence_valid,
    input  logic [     PAGE_W-1:0] fence_page,
    input  logic                   flip_wake,
    input  logic                   flip_wake_failed,
    input  logic                   flip_wake_to_device,
    output logic                   flip_req_valid,
    input  logic                   flip_req_ready,
    output logic [     PAGE_W-1:0] flip_req_page,
    output logic [   TENANT_W-1:0] flip_req_tenant,
    output logic [NUM_TENANTS-1:0] tenant_hold,
    output logic                   probe_only
);

  // Stages
  akm_pipe_op_t s0;
  akm_pipe_op_t s1;
  akm_pipe_op_t s2;
  akm_pipe_op_t s3;
  akm_payload_t s0_payload;
  akm_payload_t s3_payload;
  akm_lookup_t s3_lookup;
  akm_tag_set_t s3_tag_base;
  akm_sf_set_t s3_sf_base;
  logic s3_after_same_set;
  logic s3_fenced_q;
  logic s3_fill_arrived_q;
  logic s3_wbb_ready_q;
  logic [DATA_W-1:0] s3_fill_data;
  logic tags_init_done;
  akm_decision_t decision;
  logic decision_mshr_wait;
  logic s4_host;
  logic s5_host;
  logic data_busy;
  logic [1:0] data_busy_group;

  // Structures
  logic [TRACKERS-1:0] trk_lookup_match;
  logic [TRACKERS-1:0] trk_valid;
  akm_trk_entry_t trk_entry[TRACKERS];
  logic tenant_free_any;
  logic [TRACKER_W-1:0] tenant_free_idx;
  logic special_free_any;
  logic [TRACKER_W-1:0] special_free_idx;
  logic quota_ok;
  logic snoop_room;
  akm_payload_t fill_payload;
  logic retry_allow;
  logic retry_valid;
  logic [TRACKER_W-1:0] retry_idx;
  logic retry_take;
  logic [TRACKER_W-1:0] fill_req_trk;
  logic fill_rsp_valid;
  logic [TRACKER_W-1:0] fill_rsp_idx;
  logic [DATA_W-1:0] fill_buffer_data;
  logic [TRACKER_W-1:0] snoop_trk_idx;
  logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] tenant_count;
  logic [MSHR_COUNT_W-1:0] trk_free_count;

  logic [REPLAY_ENTRIES-1:0] rq_lookup_match;
  logic [REPLAY_ENTRIES-1:0] rq_valid;
  logic [REPLAY_ENTRIES-1:0] rq_has_next;
  logic [REPLAY_ENTRIES-1:0] rq_prev_valid;
  logic rq_free_any;
  logic [REPLAY_W-1:0] rq_free_idx;
  logic [REPLAY_COUNT_W-1:0] rq_free_count;
  logic rq_insert_valid;
  logic rq_requeue_valid;
  logic rq_release_valid;
  logic resource_event;
  logic rq_pick_allow;
  logic rq_pick_valid;
  logic [REPLAY_W-1:0] rq_pick_idx;
  akm_req_ctl_t rq_pick_ctl;
  logic [TRACKER_W-1:0] rq_pick_trk;
  logic rq_pick_take;
  akm_payload_t rq_payload;
  logic [REPLAY_ENTRIES-1:0] rq_sleep;

  logic host_park;
  logic park_insert_valid;
  logic park_keep_valid;
  logic park_release_valid;
  logic [PARK_ENTRIES-1:0] park_valid;
  logic park_offer_valid;
  logic [PARK_W-1:0] park_offer_idx;
  akm_req_ctl_t park_offer_ctl;
  logic park_offer_bias_logged;
  logic park_offer_failed;
  logic park_take;
  akm_payload_t park_payload;

  logic [LINE_ADDR_W-1:0] wbb_lookup_line[3];
  logic wbb_lookup_hit[3];
  logic [WBB_W-1:0] wbb_lookup_idx[3];
  logic wbb_free_any;
  logic wbb_free_shared;
  logic [WBB_W-1:0] wbb_free_idx;
  logic [WBB_ENTRIES-1:0] wbb_valid;
  logic [WBB_ENTRIES-1:0] wbb_writable;
  logic [WBB_ENTRIES-1:0] wbb_has_data;
  logic [WBB_ENTRIES-1:0] wbb_hold;
  logic [WBB_ENTRIES-1:0] wbb_acked;
  logic [WBB_ENTRIES-1:0] wbb_fault_wait;
  logic entry_short;
  logic entry_short_q;
  logic buffer_starved;
  logic wbb_write_valid;
  logic [WBB_W-1:0] wbb_write_idx;
  logic [DATA_W-1:0] wbb_write_data;
  logic s2_wbb_read;
  logic [WBB_W-1:0] s2_wbb_idx;
  logic wbb_free_event;
  logic scrub_valid;
  logic [LINE_ADDR_W-1:0] scrub_line;
  logic [TENANT_W-1:0] scrub_tenant;
  logic scrub_take;
  logic scrub_back_valid;
  logic scrub_end_valid;
  logic [WBB_W-1:0] scrub_end_idx;
  logic scrub_end_rewrite;
  logic scrub_snoop_done;

  logic trk_hit;
  logic [TRACKER_W-1:0] trk_idx;
  logic tail_valid;
  logic [REPLAY_W-1:0] tail_idx;
  logic wbb_hit[3];
  logic [WBB_W-1:0] wbb_idx[3];
  logic wbb_ok[3];

  logic grant_room;
  logic room_low;
  logic rq_pick_bias_logged;

  assign init_done = tags_init_done;
  assign fill_rsp_valid = lane_rsp_valid && !lane_rsp.write;
  assign fill_rsp_idx = {1'b0, lane_rsp.tag[MSHR_W-1:0]};

  akm_mshr_file u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .mshr_min(mshr_min),
      .mshr_max(mshr_max),
      .lookup_line(s2.ctl.line),
      .lookup_match(trk_lookup_match),
      .valid(trk_valid),
      .entry(trk_entry),
      .tenant_free_any(tenant_free_any),
      .tenant_free_idx(tenant_free_idx),
      .special_free_any(special_free_any),
      .special_free_idx(special_free_idx),
      .quota_tenant(s3.ctl.tenant),
      .quota_ok(quota_ok),
      .snoop_room(snoop_room),
      .alloc_valid(decision.trk_alloc_valid),
      .alloc_idx(decision.trk_alloc_idx),
      .alloc_entry(decision.trk_alloc_entry),
      .free_valid(decision.trk_free_valid),
      .free_idx(decision.trk_free_idx),
      .hold_valid(decision.trk_hold_valid),
      .hold_idx(decision.trk_hold_idx),
      .update_valid(decision.trk_update_valid),
      .update_idx(decision.trk_hold_idx),
      .update_entry(decision.trk_update_entry),
      .payload_we(decision.payload_save),
      .payload_waddr(decision.payload_idx),
      .payload_wdata(s3_payload),
      .payload_re(rst_n && s2.valid && s2.fill),
      .payload_raddr(s2.trk[MSHR_W-1:0]),
      .payload_rdata(fill_payload),
      .retry_allow(retry_allow),
      .retry_allow_host(grant_room),
      .retry_valid(retry_valid),
      .retry_idx(retry_idx),
      .retry_take(retry_take),
      .retry_back_valid(s3.valid && s3.fill),
      .retry_back_idx(s3.trk),
      .retry_back_ready(decision.wait_ready),
      .resource_event(resource_event),
      .lane_busy(lane_busy),
      .fill_req_valid(fill_req_valid),
      .fill_req_idx(fill_req_trk),
      .fill_req_take(fill_req_take),
      .fill_rsp_valid(fill_rsp_valid),
      .fill_rsp_idx(fill_rsp_idx),
      .fill_rsp_err(lane_rsp.err),
      .fill_rsp_data(lane_rsp.data),
      .fill_rsp_bias_dev(lane_rsp.bias_dev),
      .data_re(rst_n && s2.valid && s2.fill),
      .data_raddr(s2.trk[MSHR_W-1:0]),
      .data_rdata(fill_buffer_data),
      .snoop_req_valid(snoop_req_valid),
      .snoop_req_idx(snoop_trk_idx),
      .snoop_req_take(snoop_req_take),
      .tenant_count(tenant_count),
      .free_count(trk_free_count)
  );

  assign fill_req_idx = fill_req_trk[MSHR_W-1:0];
  assign fill_req_line = trk_entry[fill_req_trk].line;
  assign fill_req_tenant = trk_entry[fill_req_trk].tenant;
  assign fill_req_bias_only = trk_entry[fill_req_trk].bias_only;
  assign snoop_req.opcode = trk_entry[snoop_trk_idx].snoop_op;
  assign snoop_req.line = trk_entry[snoop_trk_idx].line;

  akm_replay_queue u_replay (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_line(s2.ctl.line),
      .lookup_match(rq_lookup_match),
      .valid(rq_valid),
      .has_next(rq_has_next),
      .prev_valid(rq_prev_valid),
      .free_any(rq_free_any),
      .free_idx(rq_free_idx),
      .free_count(rq_free_count),
      .insert_valid(rq_insert_valid),
      .insert_idx(rq_free_idx),
      .insert_ctl(s3.ctl),
      .insert_payload(s3_payload),
      .insert_wait(decision.wait_kind),
      .insert_trk(decision.wait_trk),
      .insert_ready(decision.wait_ready),
      .insert_prev_valid(decision.wait_prev_valid),
      .insert_prev_idx(decision.wait_prev_idx),
      .insert_bias_logged(decision.bias_logged),
      .requeue_valid(rq_requeue_valid),
      .requeue_idx(s3.rq_idx),
      .requeue_wait(decision.wait_kind),
      .requeue_trk(decision.wait_trk),
      .requeue_ready(decision.wait_ready),
      .requeue_bias_logged(decision.bias_logged),
      .release_valid(rq_release_valid),
      .release_idx(s3.rq_idx),
      .trk_event_valid(decision.trk_free_valid),
      .trk_event_idx(decision.trk_free_idx),
      .resource_event(resource_event),
      .flip_wake(flip_wake),
      .pick_allow(rq_pick_allow),
      .pick_allow_host(grant_room),
      .pick_sleep(rq_sleep),
      .pick_valid(rq_pick_valid),
      .pick_idx(rq_pick_idx),
      .pick_ctl(rq_pick_ctl),
      .pick_trk(rq_pick_trk),
      .pick_bias_logged(rq_pick_bias_logged),
      .pick_take(rq_pick_take),
      .payload_re(rst_n && s2.valid && s2.replay),
      .payload_raddr(s2.rq_idx),
      .payload_rdata(rq_payload)
  );

  assign resource_event = decision.trk_free_valid || wbb_free_event;

  akm_bank_park u_park (
      .clk(clk),
      .rst_n(rst_n),
      .valid(park_valid),
      .insert_valid(park_insert_valid),
      .insert_ctl(s3.ctl),
      .insert_payload(s3_payload),
      .insert_bias_logged(decision.bias_logged),
      .keep_valid(park_keep_valid),
      .keep_idx(s3.park_idx),
      .keep_bias_logged(decision.bias_logged),
      .release_valid(park_release_valid),
      .release_idx(s3.park_idx),
      .flip_wake(flip_wake),
      .wake_failed(flip_wake_failed),
      .wake_to_device(flip_wake_to_device),
      .wake_page(fence_page),
      .offer_valid(park_offer_valid),
      .offer_idx(park_offer_idx),
      .offer_ctl(park_offer_ctl),
      .offer_bias_logged(park_offer_bias_logged),
      .offer_failed(park_offer_failed),
      .offer_take(park_take),
      .payload_re(rst_n && s2.valid && s2.park),
      .payload_raddr(s2.park_idx),
      .payload_rdata(park_payload)
  );

  akm_bank_fair u_fair (
      .clk(clk),
      .rst_n(rst_n),
      .mshr_min(mshr_min),
      .mshr_max(mshr_max),
      .tenant_count(tenant_count),
      .free_count(trk_free_count),
      .decide_valid(s3.valid && s3.kind == PIPE_REQUEST),
      .decide_replay(s3.replay),
      .decide_tenant(s3.ctl.tenant),
      .decide_idx(s3.rq_idx),
      .insert_valid(rq_insert_valid),
      .insert_idx(rq_free_idx),
      .insert_prev_valid(decision.wait_prev_valid),
      .insert_prev_idx(decision.wait_prev_idx),
      .requeue_valid(rq_requeue_valid),
      .release_valid(rq_release_valid),
      .wait_kind(decision.wait_kind),
      .wait_ready(decision.wait_ready),
      .mshr_wait(decision_mshr_wait),
      .pick_valid(rq_pick_valid),
      .pick_take(rq_pick_take),
      .pick_idx(rq_pick_idx),
      .sleep(rq_sleep),
      .hold(tenant_hold)
  );

  akm_wb_buffer #(
      .LOOKUPS(3)
  ) u_wbb (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_line(wbb_lookup_line),
      .lookup_hit(wbb_lookup_hit),
      .lookup_idx(wbb_lookup_idx),
      .free_any(wbb_free_any),
      .free_idx(wbb_free_idx),
      .free_shared(wbb_free_shared),
      .valid(wbb_valid),
      .writable(wbb_writable),
      .has_data(wbb_has_data),
      .hold(wbb_hold),
      .acked(wbb_acked),
      .fault_wait(wbb_fault_wait),
      .claim(decision.claim),
      .pin_valid(decision.pin_valid),
      .pin_idx(decision.pin_idx),
      .unpin_valid(decision.unpin_valid),
      .unpin_idx(decision.unpin_idx),
      .release_valid(decision.release_valid),
      .release_idx(decision.release_idx),
      .write_valid(wbb_write_valid),
      .write_idx(wbb_write_idx),
      .write_data(wbb_write_data),
      .pipe_read_valid(s2_wbb_read),
      .pipe_read_idx(s2_wbb_idx),
      .read_data(wbb_read_data),
      .issue_valid(wb_issue_valid),
      .issue_idx(wb_issue_idx),
      .issue_line(wb_issue_line),
      .issue_tenant(wb_issue_tenant),
      .issue_take(wb_issue_take),
      .lane_busy(lane_busy),
      .ack_valid(lane_rsp_valid && lane_rsp.write),
      .ack_idx(lane_rsp.tag[WBB_W-1:0]),
      .ack_err(lane_rsp.err),
      .probe_ack(probe_done_ack),
      .free_event(wbb_free_event),
      .scrub_valid(scrub_valid),
      .scrub_line(scrub_line),
      .scrub_tenant(scrub_tenant),
      .scrub_take(scrub_take),
      .scrub_back_valid(scrub_back_valid),
      .scrub_back_idx(wbb_idx[0]),
      .scrub_end_valid(scrub_end_valid),
      .scrub_end_idx(scrub_end_idx),
      .scrub_end_rewrite(scrub_end_rewrite),
      .resource_event(resource_event),
      .query_valid(wbb_query_valid),
      .query_line(wbb_query_line),
      .query_busy(wbb_query_busy)
  );

  //--------------------------------------------------------------------------
  // S0: pick one op
  //--------------------------------------------------------------------------

  akm_bank_pick u_pick (
      .init_done(tags_init_done),
      .goack_valid(goack_valid),
      .goack_line(goack_line),
      .goack_take(goack_take),
      .snoop_done_valid(snoop_done_valid),
      .snoop_done(snoop_done),
      .snoop_done_take(snoop_done_take),
      .retry_valid(retry_valid),
      .retry_idx(retry_idx),
      .retry_ctl({
        trk_entry[retry_idx].op,
        trk_entry[retry_idx].src,
        trk_entry[retry_idx].line,
        trk_entry[retry_idx].tenant,
        trk_entry[retry_idx].tag
      }),
      .retry_bias_logged(trk_entry[retry_idx].bias_logged),
      .retry_allow(retry_allow),
      .retry_take(retry_take),
      .park_valid(park_offer_valid),
      .park_idx(park_offer_idx),
      .park_ctl(park_offer_ctl),
      .park_bias_logged(park_offer_bias_logged),
      .park_failed(park_offer_failed),
      .park_take(park_take),
      .scrub_valid(scrub_valid),
      .scrub_line(scrub_line),
      .scrub_tenant(scrub_tenant),
      .scrub_take(scrub_take),
      .replay_valid(rq_pick_valid),
      .replay_idx(rq_pick_idx),
      .replay_ctl(rq_pick_ctl),
      .replay_trk(rq_pick_trk),
      .replay_bias_logged(rq_pick_bias_logged),
      .replay_allow(rq_pick_allow),
      .replay_take(rq_pick_take),
      .replay_free_count(rq_free_count),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req(req),
      .grant_count(grant_count),
      .grant_room(grant_room),
      .room_low(room_low),
      .host_stages({
        s5_host, s4_host, s3.valid && s3.host, s2.valid && s2.host, s1.valid && s1.host
      }),
      .new_stages({
        s3.valid && s3.kind == PIPE_REQUEST && !s3.replay && !s3.fill,
        s2.valid && s2.kind == PIPE_REQUEST && !s2.replay && !s2.fill,
        s1.valid && s1.kind == PIPE_REQUEST && !s1.replay && !s1.fill
      }),
      .s1_valid(s1.valid),
      .s1_set(s1.set),
      .s1_writer(s1.writer),
      .s0(s0),
      .s0_payload(s0_payload)
  );

  // Held from reset until the first count is known
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_only <= 1'b1;
    end else begin
      probe_only <= room_low;
    end
  end


  //--------------------------------------------------------------------------
  // S1 to S3: tag read, compares and stage registers
  //--------------------------------------------------------------------------

  akm_bank_stages #(
      .BANK_ID(BANK_ID)
  ) u_stages (
      .clk(clk),
      .rst_n(rst_n),
      .way_mask(way_mask),
      .flush_lo(flush_lo),
      .flush_hi(flush_hi),
      .fence_valid(fence_valid),
      .fence_page(fence_page),
      .init_done(tags_init_done),
      .s0(s0),
      .s0_payload(s0_payload),
      .s1(s1),
      .s2(s2),
      .s3(s3),
      .s3_lookup(s3_lookup),
      .s3_tag_base(s3_tag_base),
      .s3_sf_base(s3_sf_base),
      .s3_after_same_set(s3_after_same_set),
      .s3_fenced_q(s3_fenced_q),
      .s3_payload(s3_payload),
      .s3_fill_data(s3_fill_data),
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
      .wbb_lookup_line(wbb_lookup_line),
      .wbb_lookup_hit(wbb_lookup_hit),
      .wbb_lookup_idx(wbb_lookup_idx),
      .wbb_valid(wbb_valid),
      .wbb_writable(wbb_writable),
      .wbb_has_data(wbb_has_data),
      .wbb_hold(wbb_hold),
      // Only a fill of a buffered line may take the last free entry
      .wbb_free_any(wbb_free_shared),
      .wbb_read_data(wbb_read_data),
      .s2_wbb_read(s2_wbb_read),
      .s2_wbb_idx(s2_wbb_idx),
      .wbb_hit(wbb_hit),
      .wbb_idx(wbb_idx),
      .wbb_ok(wbb_ok)
  );

  akm_bank_decide #(
      .BANK_ID(BANK_ID)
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
      .flip_req_busy(flip_req_valid),
      .decision(decision),
      .mshr_wait(decision_mshr_wait),
      .entry_short(entry_short)
  );

  // Buffer starvation. An op that went back for a new entry while only the
  // kept entry was free is noted a cycle later, off the decision path. The
  // bit clears when a new entry is claimed by anything but a fill that gives
  // up its own pin.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_short_q  <= 1'b0;
      buffer_starved <= 1'b0;
    end else begin
      entry_short_q <= s3.valid && s3.kind == PIPE_REQUEST && entry_short && wbb_free_any &&
          !wbb_free_shared;
      if (decision.claim.valid && decision.claim.allocate && !decision.unpin_valid) begin
        buffer_starved <= 1'b0;
      end else if (entry_short_q) begin
        buffer_starved <= 1'b1;
      end
    end
  end

  assign stat_tenant = s3.ctl.tenant;
  assign stat_hit = decision.stat_hit;
  assign stat_miss = decision.stat_miss;
  assign probe_done_now = decision.probe_done_now;
  assign fault_valid = decision.fault_valid;
  assign fault = decision.fault;

  // Flip request, held until the migration engine takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_req_valid  <= 1'b0;
      flip_req_page   <= '0;
      flip_req_tenant <= '0;
    end else if (decision.flip_ask) begin
      flip_req_valid  <= 1'b1;
      flip_req_page   <= page_of(s3.ctl.line);
      flip_req_tenant <= s3.ctl.tenant;
    end else if (flip_req_ready) begin
      flip_req_valid <= 1'b0;
    end
  end

  // A host request that waits for a flip leaves its replay entry or tracker
  // for the park array. A park entry is freed once its request has gone on.
  assign host_park = s3.valid && s3.kind == PIPE_REQUEST && s3.host && decision.wait_now &&
      decision.wait_kind == WAIT_FLIP;
  assign park_insert_valid = host_park && !s3.park;
  assign park_keep_valid = host_park && s3.park;
  assign park_release_valid = s3.valid && s3.park && !host_park;
  // Write-back scrubs. One ends in its own pass when no host copy is listed,
  // otherwise when its snoop result frees the scrub tracker.
  assign scrub_snoop_done = s3.valid && s3.kind == PIPE_SNOOP_DONE && decision.trk_free_valid &&
      trk_entry[decision.trk_free_idx].kind == TRK_SCRUB;
  assign scrub_back_valid = s3.valid && s3.kind == PIPE_SCRUB && decision.wait_now;
  assign scrub_end_valid = scrub_snoop_done ||
      (s3.valid && s3.kind == PIPE_SCRUB && decision.done && !decision.trk_alloc_valid);
  assign scrub_end_idx = scrub_snoop_done ? trk_entry[decision.trk_free_idx].wbb_idx : wbb_idx[0];
  assign scrub_end_rewrite = scrub_snoop_done && decision.action.wbb_write;

  assign rq_insert_valid = s3.valid && s3.kind == PIPE_REQUEST && decision.wait_now && !s3.replay &&
      !s3.fill && !host_park;
  assign rq_requeue_valid = s3.valid && s3.kind == PIPE_REQUEST && decision.wait_now && s3.replay &&
      !host_park;
  assign rq_release_valid = s3.valid && s3.kind == PIPE_REQUEST && s3.replay &&
      (decision.done || host_park);

  //--------------------------------------------------------------------------
  // S4 and S5: data array, write-back buffer and answers
  //--------------------------------------------------------------------------

  akm_bank_data u_data (
      .clk(clk),
      .rst_n(rst_n),
      .action_valid(s3.valid),
      .action(decision.action),
      .data(s3_payload.data),
      .fill_data(s3_fill_data),
      .busy(data_busy),
      .busy_group(data_busy_group),
      .s4_host(s4_host),
      .s5_host(s5_host),
      .wbb_write_valid(wbb_write_valid),
      .wbb_write_idx(wbb_write_idx),
      .wbb_write_data(wbb_write_data),
      .grant_push(grant_push),
      .grant(grant),
      .rd_valid(rd_valid),
      .rd_rsp(rd_rsp),
      .wr_valid(wr_valid),
      .wr_rsp(wr_rsp)
  );

endmodule
