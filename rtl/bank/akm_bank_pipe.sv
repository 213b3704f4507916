// Tag, snoop-filter and data pipeline of one bank. S0 picks one op per cycle
// (GoAck, snoop result, fill whose data is in, woken replay, new request),
// S1 reads the tag and
// filter arrays, S2 compares the ways and the tracker, replay and buffer
// lines, S3 decides and writes the tag and filter sets, S4 reads or writes
// the data array and S5 finishes a read-modify-write and answers. Anything
// that cannot finish in one pass parks in the replay queue until its event.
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

    output logic                   fill_req_valid,
    output logic [     MSHR_W-1:0] fill_req_idx,
    output logic [LINE_ADDR_W-1:0] fill_req_line,
    output logic [   TENANT_W-1:0] fill_req_tenant,
    input  logic                   fill_req_take,

    output logic                   wb_issue_valid,
    output logic [      WBB_W-1:0] wb_issue_idx,
    output logic [LINE_ADDR_W-1:0] wb_issue_line,
    output logic [   TENANT_W-1:0] wb_issue_tenant,
    input  logic                   wb_issue_take,
    output logic [     DATA_W-1:0] wbb_read_data,

    input logic          lane_rsp_valid,
    input akm_lane_rsp_t lane_rsp,

    output logic                           snoop_req_valid,
    output akm_d2h_snp_t                   snoop_req,
    input  logic                           snoop_req_take,
    output logic         [LINE_ADDR_W-1:0] trk_line_of_fill,
    output logic         [   TENANT_W-1:0] trk_tenant_of_fill,
    output logic         [LINE_ADDR_W-1:0] wb_ack_line,
    output logic         [   TENANT_W-1:0] wb_ack_tenant,

    output logic                stat_hit,
    output logic                stat_miss,
    output logic [TENANT_W-1:0] stat_tenant,
    output logic                probe_done_now,
    output logic                probe_done_ack,

    output logic       fault_valid,
    output akm_fault_t fault
);

  localparam int unsigned GRANT_SUM_W = $clog2(GRANT_DEPTH + 1) + 1;

  akm_pipe_op_t s0;
  akm_pipe_op_t s1;
  akm_pipe_op_t s2;
  akm_pipe_op_t s3;
  akm_payload_t s0_payload;
  akm_payload_t s1_payload;
  akm_payload_t s2_payload;
  akm_payload_t s3_payload_q;
  akm_payload_t s3_payload;
  logic [DATA_W-1:0] s3_fill_data;

  // S2 results held for S3
  akm_lookup_t lookup;
  akm_lookup_t s3_lookup;
  akm_tag_set_t s3_tag_set;
  akm_sf_set_t s3_sf_set;
  logic [TRACKERS-1:0] s3_trk_match_q;
  logic [REPLAY_ENTRIES-1:0] s3_rq_match_q;
  logic s3_wbb_hit_q[3];
  logic [WBB_W-1:0] s3_wbb_idx_q[3];
  logic s3_fill_arrived_q;
  logic s3_wbb_ready_q;
  logic s3_fill_from_wbb_q;
  logic s3_fill_from_payload_q;

  akm_data_action_t action;
  logic s4_host;
  logic s5_host;

  // Structures
  logic tags_init_done;
  akm_tag_set_t tag_cur;
  akm_sf_set_t sf_cur;
  akm_tag_set_t tag_new;
  akm_sf_set_t sf_new;
  akm_tag_set_t last_tag;
  akm_sf_set_t last_sf;
  logic s3_after_same_set;
  akm_tag_set_t s3_tag_base;
  akm_sf_set_t s3_sf_base;

  logic [TRACKERS-1:0] trk_lookup_match;
  logic [TRACKERS-1:0] trk_valid;
  akm_trk_entry_t trk_entry[TRACKERS];
  logic tenant_free_any;
  logic [TRACKER_W-1:0] tenant_free_idx;
  logic special_free_any;
  logic [TRACKER_W-1:0] special_free_idx;
  logic quota_ok;
  logic snoop_room;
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
  akm_payload_t fill_payload;
  logic retry_allow;
  logic retry_valid;
  logic [TRACKER_W-1:0] retry_idx;
  logic retry_set_busy;
  logic take_fill;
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
  logic done;
  logic wait_now;
  akm_wait_e wait_kind;
  logic [TRACKER_W-1:0] wait_trk;
  logic wait_ready;
  logic wait_prev_valid;
  logic [REPLAY_W-1:0] wait_prev_idx;
  logic resource_event;
  logic rq_pick_allow;
  logic rq_pick_allow_host;
  logic rq_pick_valid;
  logic [REPLAY_W-1:0] rq_pick_idx;
  akm_req_ctl_t rq_pick_ctl;
  logic [TRACKER_W-1:0] rq_pick_trk;
  logic rq_pick_take;
  akm_payload_t rq_payload;

  logic [LINE_ADDR_W-1:0] wbb_lookup_line[3];
  logic wbb_lookup_hit[3];
  logic [WBB_W-1:0] wbb_lookup_idx[3];
  logic wbb_free_any;
  logic [WBB_W-1:0] wbb_free_idx;
  logic [WBB_ENTRIES-1:0] wbb_valid;
  logic [WBB_ENTRIES-1:0] wbb_writable;
  logic [WBB_ENTRIES-1:0] wbb_has_data;
  logic [WBB_ENTRIES-1:0] wbb_hold;
  logic claim_valid;
  logic claim_new;
  logic [WBB_W-1:0] claim_idx;
  logic [LINE_ADDR_W-1:0] claim_line;
  logic [TENANT_W-1:0] claim_tenant;
  logic claim_probe;
  logic pin_valid;
  logic [WBB_W-1:0] pin_idx;
  logic unpin_valid;
  logic [WBB_W-1:0] unpin_idx;
  logic wbb_release_valid;
  logic [WBB_W-1:0] wbb_release_idx;
  logic wbb_write_valid;
  logic [WBB_W-1:0] wbb_write_idx;
  logic [DATA_W-1:0] wbb_write_data;
  logic s2_wbb_read;
  logic [WBB_W-1:0] s2_wbb_idx;
  logic wbb_free_event;

  logic trk_hit;
  logic [TRACKER_W-1:0] trk_idx;
  logic tail_valid;
  logic [REPLAY_W-1:0] tail_idx;
  logic wbb_hit[3];
  logic [WBB_W-1:0] wbb_idx[3];
  logic wbb_ok[3];

  // Decision of the cycle before, for the op one behind
  logic fwd_trk_valid;
  logic [TRACKER_W-1:0] fwd_trk_idx;
  logic [LINE_ADDR_W-1:0] fwd_trk_line;
  logic fwd_rq_valid;
  logic [REPLAY_W-1:0] fwd_rq_idx;
  logic [LINE_ADDR_W-1:0] fwd_rq_line;
  logic fwd_claim_valid;
  logic [WBB_W-1:0] fwd_claim_idx;
  logic [LINE_ADDR_W-1:0] fwd_claim_line;

  // S0 selection
  logic slot_block;
  logic [2:0] host_inflight;
  logic grant_room;
  logic [1:0] new_inflight;
  logic admit;
  logic snoop_set_busy;
  logic replay_set_busy;
  logic new_set_busy;
  logic take_goack;
  logic take_snoop;
  logic take_replay;
  logic take_new;

  // Data stages
  logic data_busy;
  logic [1:0] data_busy_group;

  //--------------------------------------------------------------------------
  // Structures
  //--------------------------------------------------------------------------

  akm_bank_tags u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(tags_init_done),
      .read_valid(s1.valid),
      .read_set(s1.set),
      .lookup_set(s2.set),
      .tag_set(tag_cur),
      .sf_set(sf_cur),
      .write_valid(s3.valid),
      .write_set(s3.set),
      .tag_wdata(tag_new),
      .sf_wdata(sf_new),
      .last_tag(last_tag),
      .last_sf(last_sf)
  );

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
      .alloc_valid(trk_alloc_valid),
      .alloc_idx(trk_alloc_idx),
      .alloc_entry(trk_alloc_entry),
      .free_valid(trk_free_valid),
      .free_idx(trk_free_idx),
      .hold_valid(trk_hold_valid),
      .hold_idx(trk_hold_idx),
      .update_valid(trk_update_valid),
      .update_idx(trk_hold_idx),
      .update_entry(trk_update_entry),
      .payload_we(payload_save),
      .payload_waddr(payload_idx),
      .payload_wdata(s3_payload),
      .payload_re(rst_n && s2.valid && s2.fill),
      .payload_raddr(s2.trk[MSHR_W-1:0]),
      .payload_rdata(fill_payload),
      .retry_allow(retry_allow),
      .retry_allow_host(grant_room),
      .retry_valid(retry_valid),
      .retry_idx(retry_idx),
      .retry_take(take_fill),
      .retry_back_valid(s3.valid && s3.fill),
      .retry_back_idx(s3.trk),
      .retry_back_ready(wait_ready),
      .resource_event(resource_event),
      .fill_req_valid(fill_req_valid),
      .fill_req_idx(fill_req_trk),
      .fill_req_take(fill_req_take),
      .fill_rsp_valid(fill_rsp_valid),
      .fill_rsp_idx(fill_rsp_idx),
      .fill_rsp_err(lane_rsp.err),
      .fill_rsp_data(lane_rsp.data),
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
  assign snoop_req.opcode = trk_entry[snoop_trk_idx].snoop_op;
  assign snoop_req.line = trk_entry[snoop_trk_idx].line;
  assign trk_line_of_fill = trk_entry[fill_rsp_idx].line;
  assign trk_tenant_of_fill = trk_entry[fill_rsp_idx].tenant;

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
      .insert_wait(wait_kind),
      .insert_trk(wait_trk),
      .insert_ready(wait_ready),
      .insert_prev_valid(wait_prev_valid),
      .insert_prev_idx(wait_prev_idx),
      .requeue_valid(rq_requeue_valid),
      .requeue_idx(s3.rq_idx),
      .requeue_wait(wait_kind),
      .requeue_trk(wait_trk),
      .requeue_ready(wait_ready),
      .release_valid(rq_release_valid),
      .release_idx(s3.rq_idx),
      .trk_event_valid(trk_free_valid),
      .trk_event_idx(trk_free_idx),
      .resource_event(resource_event),
      .pick_allow(rq_pick_allow),
      .pick_allow_host(rq_pick_allow_host),
      .pick_valid(rq_pick_valid),
      .pick_idx(rq_pick_idx),
      .pick_ctl(rq_pick_ctl),
      .pick_trk(rq_pick_trk),
      .pick_take(rq_pick_take),
      .payload_re(rst_n && s2.valid && s2.replay),
      .payload_raddr(s2.rq_idx),
      .payload_rdata(rq_payload)
  );

  assign resource_event = trk_free_valid || wbb_free_event;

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
      .valid(wbb_valid),
      .writable(wbb_writable),
      .has_data(wbb_has_data),
      .hold(wbb_hold),
      .claim_valid(claim_valid),
      .claim_new(claim_new),
      .claim_idx(claim_idx),
      .claim_line(claim_line),
      .claim_tenant(claim_tenant),
      .claim_probe(claim_probe),
      .pin_valid(pin_valid),
      .pin_idx(pin_idx),
      .unpin_valid(unpin_valid),
      .unpin_idx(unpin_idx),
      .release_valid(wbb_release_valid),
      .release_idx(wbb_release_idx),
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
      .ack_valid(lane_rsp_valid && lane_rsp.write),
      .ack_idx(lane_rsp.tag[WBB_W-1:0]),
      .ack_line(wb_ack_line),
      .ack_tenant(wb_ack_tenant),
      .probe_ack(probe_done_ack),
      .free_event(wbb_free_event)
  );

  //--------------------------------------------------------------------------
  // S0: pick one op
  //--------------------------------------------------------------------------

  // Two ops of one set never run back to back, because the compares of the
  // second one are made in S2 while the first is still deciding in S3. A
  // GoAck is the exception: it only unlocks its own filter entry, which no
  // other op can move, and it must never wait because its queue has no
  // credit. It takes the set written just before it from the last-write flops.
  function automatic logic set_busy(input logic [BANK_SET_W-1:0] set);
    return s1.valid && s1.set == set;
  endfunction

  assign slot_block = s1.valid && s1.writer;
  assign host_inflight = 3'(s1.valid && s1.host) + 3'(s2.valid && s2.host) +
      3'(s3.valid && s3.host) + 3'(s4_host) + 3'(s5_host);
  assign grant_room = GRANT_SUM_W'(grant_count) + GRANT_SUM_W'(host_inflight) <
      GRANT_SUM_W'(GRANT_DEPTH);
  assign new_inflight = 2'(s1.valid && s1.kind == PIPE_REQUEST && !s1.replay && !s1.fill) +
      2'(s2.valid && s2.kind == PIPE_REQUEST && !s2.replay && !s2.fill) +
      2'(s3.valid && s3.kind == PIPE_REQUEST && !s3.replay && !s3.fill);

  // Probes may use the reserved replay entries
  always_comb begin
    logic [REPLAY_COUNT_W:0] needed;
    needed = (REPLAY_COUNT_W + 1)'(new_inflight);
    if (!is_probe_op(req.op)) begin
      needed = needed + (REPLAY_COUNT_W + 1)'(REPLAY_PROBE_RESERVE);
    end
    admit = (REPLAY_COUNT_W + 1)'(rq_free_count) > needed;
  end

  assign snoop_set_busy = set_busy(bank_set_of(snoop_done.line));
  assign retry_set_busy = set_busy(bank_set_of(trk_entry[retry_idx].line));
  assign replay_set_busy = set_busy(op_set_of(rq_pick_ctl.op, rq_pick_ctl.line));
  assign new_set_busy = set_busy(op_set_of(req.op, req.line));

  assign take_goack = tags_init_done && goack_valid;
  assign take_snoop = tags_init_done && !goack_valid && snoop_done_valid && !snoop_set_busy;
  assign retry_allow = tags_init_done && !goack_valid && !snoop_done_valid && !slot_block;
  assign take_fill = retry_valid && !retry_set_busy;
  assign rq_pick_allow = retry_allow && !retry_valid;
  assign rq_pick_allow_host = grant_room;
  assign take_replay = rq_pick_valid && !replay_set_busy;
  assign rq_pick_take = take_replay;
  assign req_ready = rq_pick_allow && !rq_pick_valid && admit && !new_set_busy &&
      (grant_room || !is_host_src(
      req.src
  ));
  assign take_new = req_valid && req_ready;
  assign goack_take = take_goack;
  assign snoop_done_take = take_snoop;

  always_comb begin
    s0 = '0;
    s0_payload = '0;
    if (take_goack) begin
      s0.valid = 1'b1;
      s0.kind = PIPE_GOACK;
      s0.ctl.line = goack_line;
    end else if (take_snoop) begin
      s0.valid = 1'b1;
      s0.kind = PIPE_SNOOP_DONE;
      s0.ctl.line = snoop_done.line;
      s0.snoop_shared = snoop_done.state_shared;
      s0.snoop_dirty = snoop_done.dirty;
      s0_payload.data = snoop_done.data;
    end else if (take_fill) begin
      s0.valid = 1'b1;
      s0.kind = PIPE_REQUEST;
      s0.ctl.op = trk_entry[retry_idx].op;
      s0.ctl.src = trk_entry[retry_idx].src;
      s0.ctl.line = trk_entry[retry_idx].line;
      s0.ctl.tenant = trk_entry[retry_idx].tenant;
      s0.ctl.tag = trk_entry[retry_idx].tag;
      s0.fill = 1'b1;
      s0.trk = retry_idx;
      s0.writer = 1'b1;
      s0.host = is_host_src(trk_entry[retry_idx].src);
    end else if (take_replay) begin
      s0.valid = 1'b1;
      s0.kind = PIPE_REQUEST;
      s0.ctl = rq_pick_ctl;
      s0.replay = 1'b1;
      s0.rq_idx = rq_pick_idx;
      s0.trk = rq_pick_trk;
      s0.writer = 1'b1;
      s0.host = is_host_src(rq_pick_ctl.src);
    end else if (take_new) begin
      s0.valid = 1'b1;
      s0.kind = PIPE_REQUEST;
      s0.ctl.op = req.op;
      s0.ctl.src = req.src;
      s0.ctl.line = req.line;
      s0.ctl.tenant = req.tenant;
      s0.ctl.tag = req.tag;
      s0.writer = is_writer_op(req.op, req.be);
      s0.host = is_host_src(req.src);
      s0_payload.be = req.be;
      s0_payload.data = req.data;
    end
    s0.set = op_set_of(s0.ctl.op, s0.ctl.line);
  end

  //--------------------------------------------------------------------------
  // S1: tag and filter read (in akm_bank_tags)
  //--------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1 <= '0;
      s2 <= '0;
    end else begin
      s1 <= s0;
      s2 <= s1;
    end
  end

  always_ff @(posedge clk) begin
    s1_payload <= s0_payload;
    s2_payload <= s1_payload;
  end

  //--------------------------------------------------------------------------
  // S2: compares
  //--------------------------------------------------------------------------

  akm_bank_lookup #(
      .BANK_ID(BANK_ID)
  ) u_lookup (
      .op(s2.ctl.op),
      .line(s2.ctl.line),
      .set(s2.set),
      .way_mask(way_mask[s2.ctl.tenant]),
      .flush_lo(flush_lo),
      .flush_hi(flush_hi),
      .tag_set(tag_cur),
      .sf_set(sf_cur),
      .result(lookup)
  );

  assign wbb_lookup_line[0] = s2.ctl.line;
  assign wbb_lookup_line[1] = is_way_probe_op(s2.ctl.op) ? lookup.probe_line : lookup.victim_line;
  assign wbb_lookup_line[2] = lookup.sf_victim_line;

  // A fill from the write-back buffer reads it here
  assign s2_wbb_read = s2.valid && s2.fill && trk_entry[s2.trk].from_wbb;
  assign s2_wbb_idx = trk_entry[s2.trk].wbb_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3 <= '0;
      s3_trk_match_q <= '0;
      s3_rq_match_q <= '0;
      s3_wbb_hit_q <= '{default: 1'b0};
      s3_fill_arrived_q <= 1'b0;
      s3_wbb_ready_q <= 1'b0;
      s3_fill_from_wbb_q <= 1'b0;
      s3_fill_from_payload_q <= 1'b0;
      s3_after_same_set <= 1'b0;
    end else begin
      s3 <= s2;
      s3_after_same_set <= s2.valid && s3.valid && s2.set == s3.set;
      s3_trk_match_q <= trk_lookup_match;
      s3_rq_match_q <= rq_lookup_match;
      s3_wbb_hit_q <= wbb_lookup_hit;
      s3_fill_arrived_q <= trk_entry[s2.trk].data_arrived;
      s3_wbb_ready_q <= s2_wbb_read && wbb_has_data[s2_wbb_idx] && !wbb_hold[s2_wbb_idx];
      s3_fill_from_wbb_q <= s2_wbb_read;
      s3_fill_from_payload_q <= trk_entry[s2.trk].from_payload;
    end
  end

  always_ff @(posedge clk) begin
    s3_payload_q <= s2_payload;
    s3_lookup <= lookup;
    s3_tag_set <= tag_cur;
    s3_sf_set <= sf_cur;
    s3_wbb_idx_q <= wbb_lookup_idx;
  end

  //--------------------------------------------------------------------------
  // S3: decide
  //--------------------------------------------------------------------------

  always_comb begin
    if (s3.fill) begin
      s3_payload = fill_payload;
    end else if (s3.replay) begin
      s3_payload = rq_payload;
    end else begin
      s3_payload = s3_payload_q;
    end
  end

  assign s3_tag_base = s3_after_same_set ? last_tag : s3_tag_set;
  assign s3_sf_base  = s3_after_same_set ? last_sf : s3_sf_set;
  always_comb begin
    if (s3_fill_from_wbb_q) begin
      s3_fill_data = wbb_read_data;
    end else if (s3_fill_from_payload_q) begin
      s3_fill_data = fill_payload.data;
    end else begin
      s3_fill_data = fill_buffer_data;
    end
  end

  akm_bank_fwd u_fwd (
      .line(s3.ctl.line),
      .victim_line(is_way_probe_op(s3.ctl.op) ? s3_lookup.probe_line : s3_lookup.victim_line),
      .sf_victim_line(s3_lookup.sf_victim_line),
      .trk_match_q(s3_trk_match_q),
      .trk_valid(trk_valid),
      .fwd_trk_valid(fwd_trk_valid),
      .fwd_trk_idx(fwd_trk_idx),
      .fwd_trk_line(fwd_trk_line),
      .trk_hit(trk_hit),
      .trk_idx(trk_idx),
      .rq_match_q(s3_rq_match_q),
      .rq_valid(rq_valid),
      .rq_has_next(rq_has_next),
      .fwd_rq_valid(fwd_rq_valid),
      .fwd_rq_idx(fwd_rq_idx),
      .fwd_rq_line(fwd_rq_line),
      .tail_valid(tail_valid),
      .tail_idx(tail_idx),
      .wbb_hit_q(s3_wbb_hit_q),
      .wbb_idx_q(s3_wbb_idx_q),
      .wbb_valid(wbb_valid),
      .wbb_writable(wbb_writable),
      .wbb_free_any(wbb_free_any),
      .fwd_claim_valid(fwd_claim_valid),
      .fwd_claim_idx(fwd_claim_idx),
      .fwd_claim_line(fwd_claim_line),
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
      .wbb_free_idx(wbb_free_idx),
      .data_busy(data_busy),
      .data_busy_group(data_busy_group),
      .done(done),
      .wait_now(wait_now),
      .wait_kind(wait_kind),
      .wait_trk(wait_trk),
      .wait_ready(wait_ready),
      .wait_prev_valid(wait_prev_valid),
      .wait_prev_idx(wait_prev_idx),
      .tag_new(tag_new),
      .sf_new(sf_new),
      .trk_alloc_valid(trk_alloc_valid),
      .trk_alloc_idx(trk_alloc_idx),
      .trk_alloc_entry(trk_alloc_entry),
      .trk_free_valid(trk_free_valid),
      .trk_free_idx(trk_free_idx),
      .trk_hold_valid(trk_hold_valid),
      .trk_hold_idx(trk_hold_idx),
      .trk_update_valid(trk_update_valid),
      .trk_update_entry(trk_update_entry),
      .payload_save(payload_save),
      .payload_idx(payload_idx),
      .claim_valid(claim_valid),
      .claim_new(claim_new),
      .claim_idx(claim_idx),
      .claim_line(claim_line),
      .claim_tenant(claim_tenant),
      .claim_probe(claim_probe),
      .pin_valid(pin_valid),
      .pin_idx(pin_idx),
      .unpin_valid(unpin_valid),
      .unpin_idx(unpin_idx),
      .release_valid(wbb_release_valid),
      .release_idx(wbb_release_idx),
      .action(action),
      .stat_hit(stat_hit),
      .stat_miss(stat_miss),
      .probe_done_now(probe_done_now),
      .fault_valid(fault_valid),
      .fault(fault)
  );

  assign stat_tenant = s3.ctl.tenant;
  assign rq_insert_valid = s3.valid && s3.kind == PIPE_REQUEST && wait_now && !s3.replay &&
      !s3.fill;
  assign rq_requeue_valid = s3.valid && s3.kind == PIPE_REQUEST && wait_now && s3.replay;
  assign rq_release_valid = s3.valid && s3.kind == PIPE_REQUEST && done && s3.replay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_trk_valid <= 1'b0;
      fwd_trk_idx <= '0;
      fwd_trk_line <= '0;
      fwd_rq_valid <= 1'b0;
      fwd_rq_idx <= '0;
      fwd_rq_line <= '0;
      fwd_claim_valid <= 1'b0;
      fwd_claim_idx <= '0;
      fwd_claim_line <= '0;
    end else begin
      fwd_trk_valid <= trk_alloc_valid;
      fwd_trk_idx <= trk_alloc_idx;
      fwd_trk_line <= trk_alloc_entry.line;
      fwd_rq_valid <= rq_insert_valid;
      fwd_rq_idx <= rq_free_idx;
      fwd_rq_line <= s3.ctl.line;
      fwd_claim_valid <= claim_valid && claim_new;
      fwd_claim_idx <= claim_idx;
      fwd_claim_line <= claim_line;
    end
  end

  //--------------------------------------------------------------------------
  // S4 and S5: data array, write-back buffer and answers
  //--------------------------------------------------------------------------

  akm_bank_data u_data (
      .clk(clk),
      .rst_n(rst_n),
      .action_valid(s3.valid),
      .action(action),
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
