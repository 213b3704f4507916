// Tag, snoop-filter and data pipeline of one bank. S0 picks one op per cycle
// (GoAck, snoop result, woken replay, new request), S1 reads the tag and
// snoop-filter arrays and compares the line against the trackers and the
// replay queue, S2 compares the 16 ways and decides, S3 reads the data array
// and S4 writes it and answers. Anything that cannot finish in one pass
// takes a tracker and parks in the replay queue until its event.
module akm_bank_pipe
  import akm_pkg::*;
  import akm_bank_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input logic     clk,
    input logic     rst_n,
    input akm_cfg_t cfg,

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
    output logic [  TRACKER_W-1:0] fill_req_idx,
    output logic [LINE_ADDR_W-1:0] fill_req_line,
    output logic [   TENANT_W-1:0] fill_req_tenant,
    input  logic                   fill_req_take,

    output logic                   wb_issue_valid,
    output logic [      WBB_W-1:0] wb_issue_idx,
    output logic [LINE_ADDR_W-1:0] wb_issue_line,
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

    output logic                stat_hit,
    output logic                stat_miss,
    output logic [TENANT_W-1:0] stat_tenant,
    output logic                probe_done_now,
    output logic                probe_done_ack,

    output logic       fault_valid,
    output akm_fault_t fault
);

  typedef struct packed {
    logic valid;
    akm_pipe_kind_e kind;
    akm_req_ctl_t ctl;
    logic replay;
    logic [REPLAY_W-1:0] rq_idx;
    logic [TRACKER_W-1:0] trk;
    logic snoop_shared;
    logic snoop_dirty;
    logic [BANK_SET_W-1:0] set;
    logic writer;
    logic host;
  } akm_pipe_op_t;

  // Work for the data stages, decided in S2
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

  akm_pipe_op_t s1;
  akm_pipe_op_t s2;
  akm_payload_t s1_payload;
  akm_payload_t s2_payload_q;
  akm_payload_t s2_payload;
  logic [DATA_W-1:0] s2_fill_data;
  logic [TRACKERS-1:0] s2_trk_match_q;
  logic [REPLAY_ENTRIES-1:0] s2_rq_match_q;
  logic s2_fill_arrived_q;
  logic s2_wbb_ready_q;
  logic s2_fill_from_wbb_q;

  akm_data_action_t s3_action;
  akm_data_action_t s4_action;
  akm_payload_t s3_payload;
  akm_payload_t s4_payload;
  logic [DATA_W-1:0] s3_fill_data;
  logic [DATA_W-1:0] s4_fill_data;

  // Structures
  logic tags_init_done;
  akm_tag_set_t tag_cur;
  akm_sf_set_t sf_cur;
  akm_tag_set_t tag_new;
  akm_sf_set_t sf_new;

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
  logic fill_rsp_valid;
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
  akm_wait_e wait_kind;
  logic [TRACKER_W-1:0] wait_trk;
  logic wait_ready;
  logic wait_prev_valid;
  logic [REPLAY_W-1:0] wait_prev_idx;
  logic rq_requeue_valid;
  logic rq_release_valid;
  logic trk_event_valid[2];
  logic [TRACKER_W-1:0] trk_event_idx[2];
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
  logic wbb_lookup_ok[3];
  logic wbb_free_any;
  logic [WBB_W-1:0] wbb_free_idx;
  logic [WBB_ENTRIES-1:0] wbb_has_data;
  logic [WBB_ENTRIES-1:0] wbb_hold;
  logic claim_valid;
  logic claim_new;
  logic [WBB_W-1:0] claim_idx;
  logic [LINE_ADDR_W-1:0] claim_line;
  logic claim_probe;
  logic pin_valid;
  logic unpin_valid;
  logic [WBB_W-1:0] unpin_idx;
  logic wbb_release_valid;
  logic [WBB_W-1:0] wbb_release_idx;
  logic wbb_write_valid;
  logic [DATA_W-1:0] wbb_write_data;
  logic s1_wbb_read;
  logic [WBB_W-1:0] s1_wbb_idx;
  logic wbb_free_event;

  // Forwarding of the previous decision
  logic fwd_trk_valid;
  logic [TRACKER_W-1:0] fwd_trk_idx;
  logic [LINE_ADDR_W-1:0] fwd_trk_line;
  logic fwd_rq_valid;
  logic [REPLAY_W-1:0] fwd_rq_idx;
  logic [LINE_ADDR_W-1:0] fwd_rq_line;

  // S0 selection
  logic slot_block;
  logic [2:0] host_inflight;
  logic grant_room;
  logic [1:0] new_inflight;
  logic admit;
  logic take_goack;
  logic take_snoop;
  logic take_replay;
  logic take_new;
  akm_pipe_op_t s0;
  akm_payload_t s0_payload;

  // S2 decision
  akm_data_action_t action;
  logic done;
  logic wait_now;
  logic [TRACKERS-1:0] trk_match;
  logic trk_hit;
  logic [TRACKER_W-1:0] trk_idx;
  akm_trk_entry_t trk;
  logic [REPLAY_ENTRIES-1:0] rq_match;
  logic tail_valid;
  logic [REPLAY_W-1:0] tail_idx;
  logic [REPLAY_W-1:0] my_entry;
  logic [BANK_TAG_W-1:0] line_tag;
  logic [BANK_WAYS-1:0] hit_vec;
  logic hit;
  logic [BANK_WAY_W-1:0] hit_way;
  akm_tag_entry_t hit_entry;
  logic [BANK_WAYS-1:0] way_valid;
  logic [BANK_WAYS-1:0] allowed_ways;
  logic victim_valid;
  logic [BANK_WAY_W-1:0] victim_way;
  akm_tag_entry_t victim_entry;
  logic victim_dirty;
  logic [LINE_ADDR_W-1:0] victim_line;
  logic [SF_WAYS-1:0] sf_vec;
  logic sf_hit;
  logic [BANK_WAY_W-1:0] sf_way;
  akm_host_state_e sf_state;
  logic [SF_WAYS-1:0] sf_free_vec;
  logic sf_free_any;
  logic [BANK_WAY_W-1:0] sf_free_way;
  logic [SF_WAYS-1:0] sf_evictable;
  logic sf_victim_valid;
  logic [BANK_WAY_W-1:0] sf_victim_way;
  logic [LINE_ADDR_W-1:0] sf_victim_line;
  logic [BANK_WAY_W-1:0] probe_way;
  akm_tag_entry_t probe_entry;
  logic [LINE_ADDR_W-1:0] probe_line;
  logic probe_in_range;
  logic way_probe;
  logic fill_mine;
  logic fill_ready;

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
      .write_valid(s2.valid),
      .write_set(s2.set),
      .tag_wdata(tag_new),
      .sf_wdata(sf_new)
  );

  assign init_done = tags_init_done;
  assign fill_rsp_valid = lane_rsp_valid && !lane_rsp.write;

  akm_mshr_file u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .mshr_min(cfg.mshr_min),
      .mshr_max(cfg.mshr_max),
      .lookup_line(s1.ctl.line),
      .lookup_match(trk_lookup_match),
      .valid(trk_valid),
      .entry(trk_entry),
      .tenant_free_any(tenant_free_any),
      .tenant_free_idx(tenant_free_idx),
      .special_free_any(special_free_any),
      .special_free_idx(special_free_idx),
      .quota_tenant(s2.ctl.tenant),
      .quota_ok(quota_ok),
      .snoop_room(snoop_room),
      .alloc_valid(trk_alloc_valid),
      .alloc_idx(trk_alloc_idx),
      .alloc_entry(trk_alloc_entry),
      .free_valid(trk_free_valid),
      .free_idx(trk_free_idx),
      .hold_valid(trk_hold_valid),
      .hold_idx(trk_idx),
      .fill_req_valid(fill_req_valid),
      .fill_req_idx(fill_req_idx),
      .fill_req_take(fill_req_take),
      .fill_rsp_valid(fill_rsp_valid),
      .fill_rsp_idx({1'b0, lane_rsp.tag[MSHR_W-1:0]}),
      .fill_rsp_err(lane_rsp.err),
      .fill_rsp_data(lane_rsp.data),
      .data_re(s1.valid && s1.replay),
      .data_raddr(s1.trk[MSHR_W-1:0]),
      .data_rdata(fill_buffer_data),
      .snoop_req_valid(snoop_req_valid),
      .snoop_req_idx(snoop_trk_idx),
      .snoop_req_take(snoop_req_take),
      .tenant_count(tenant_count),
      .free_count(trk_free_count)
  );

  assign fill_req_line = trk_entry[fill_req_idx].line;
  assign fill_req_tenant = trk_entry[fill_req_idx].tenant;
  assign snoop_req.opcode = trk_entry[snoop_trk_idx].snoop_op;
  assign snoop_req.line = trk_entry[snoop_trk_idx].line;
  assign trk_line_of_fill = trk_entry[{1'b0, lane_rsp.tag[MSHR_W-1:0]}].line;
  assign trk_tenant_of_fill = trk_entry[{1'b0, lane_rsp.tag[MSHR_W-1:0]}].tenant;

  akm_replay_queue u_replay (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_line(s1.ctl.line),
      .lookup_match(rq_lookup_match),
      .valid(rq_valid),
      .has_next(rq_has_next),
      .prev_valid(rq_prev_valid),
      .free_any(rq_free_any),
      .free_idx(rq_free_idx),
      .free_count(rq_free_count),
      .insert_valid(rq_insert_valid),
      .insert_idx(rq_free_idx),
      .insert_ctl(s2.ctl),
      .insert_payload(s2_payload),
      .insert_wait(wait_kind),
      .insert_trk(wait_trk),
      .insert_ready(wait_ready),
      .insert_prev_valid(wait_prev_valid),
      .insert_prev_idx(wait_prev_idx),
      .requeue_valid(rq_requeue_valid),
      .requeue_idx(s2.rq_idx),
      .requeue_wait(wait_kind),
      .requeue_trk(wait_trk),
      .requeue_ready(wait_ready),
      .release_valid(rq_release_valid),
      .release_idx(s2.rq_idx),
      .trk_event_valid(trk_event_valid),
      .trk_event_idx(trk_event_idx),
      .resource_event(resource_event),
      .pick_allow(rq_pick_allow),
      .pick_allow_host(rq_pick_allow_host),
      .pick_valid(rq_pick_valid),
      .pick_idx(rq_pick_idx),
      .pick_ctl(rq_pick_ctl),
      .pick_trk(rq_pick_trk),
      .pick_take(rq_pick_take),
      .payload_re(rst_n && s1.valid && s1.replay),
      .payload_raddr(s1.rq_idx),
      .payload_rdata(rq_payload)
  );

  assign trk_event_valid[0] = fill_rsp_valid;
  assign trk_event_idx[0] = {1'b0, lane_rsp.tag[MSHR_W-1:0]};
  assign trk_event_valid[1] = trk_free_valid;
  assign trk_event_idx[1] = trk_free_idx;
  assign resource_event = trk_free_valid || wbb_free_event;

  akm_wb_buffer #(
      .LOOKUPS(3)
  ) u_wbb (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_line(wbb_lookup_line),
      .lookup_hit(wbb_lookup_hit),
      .lookup_idx(wbb_lookup_idx),
      .lookup_ok(wbb_lookup_ok),
      .free_any(wbb_free_any),
      .free_idx(wbb_free_idx),
      .has_data(wbb_has_data),
      .hold(wbb_hold),
      .claim_valid(claim_valid),
      .claim_new(claim_new),
      .claim_idx(claim_idx),
      .claim_line(claim_line),
      .claim_probe(claim_probe),
      .pin_valid(pin_valid),
      .pin_idx(wbb_lookup_idx[0]),
      .unpin_valid(unpin_valid),
      .unpin_idx(unpin_idx),
      .release_valid(wbb_release_valid),
      .release_idx(wbb_release_idx),
      .write_valid(wbb_write_valid),
      .write_idx(s4_action.wbb_idx),
      .write_data(wbb_write_data),
      .pipe_read_valid(s1_wbb_read),
      .pipe_read_idx(s1_wbb_idx),
      .read_data(wbb_read_data),
      .issue_valid(wb_issue_valid),
      .issue_idx(wb_issue_idx),
      .issue_line(wb_issue_line),
      .issue_take(wb_issue_take),
      .ack_valid(lane_rsp_valid && lane_rsp.write),
      .ack_idx(lane_rsp.tag[WBB_W-1:0]),
      .ack_line(wb_ack_line),
      .probe_ack(probe_done_ack),
      .free_event(wbb_free_event)
  );

  //--------------------------------------------------------------------------
  // S0: pick one op
  //--------------------------------------------------------------------------

  assign slot_block = s1.valid && s1.writer;
  assign host_inflight = 3'(s1.valid && s1.host) + 3'(s2.valid && s2.host) +
      3'(s3_action.valid && s3_action.host) + 3'(s4_action.valid && s4_action.host);
  assign grant_room = (3'(grant_count) + host_inflight) < 3'(GRANT_DEPTH);
  assign new_inflight = 2'(s1.valid && s1.kind == PIPE_REQUEST && !s1.replay) +
      2'(s2.valid && s2.kind == PIPE_REQUEST && !s2.replay);

  // Probes may use the reserved replay entries
  always_comb begin
    logic [REPLAY_COUNT_W:0] needed;
    needed = (REPLAY_COUNT_W + 1)'(new_inflight);
    if (!is_probe_op(req.op)) begin
      needed = needed + (REPLAY_COUNT_W + 1)'(REPLAY_PROBE_RESERVE);
    end
    admit = (REPLAY_COUNT_W + 1)'(rq_free_count) > needed;
  end

  assign take_goack = tags_init_done && goack_valid;
  assign take_snoop = tags_init_done && !goack_valid && snoop_done_valid;
  assign rq_pick_allow = tags_init_done && !goack_valid && !snoop_done_valid && !slot_block;
  assign rq_pick_allow_host = grant_room;
  assign take_replay = rq_pick_valid;
  assign rq_pick_take = take_replay;
  assign req_ready = rq_pick_allow && !rq_pick_valid && admit && (grant_room || !is_host_src(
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
      s0.writer = is_writer_op(req.op);
      s0.host = is_host_src(req.src);
      s0_payload.be = req.be;
      s0_payload.data = req.data;
    end
    s0.set = op_set_of(s0.ctl.op, s0.ctl.line);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1 <= '0;
    end else begin
      s1 <= s0;
    end
  end

  always_ff @(posedge clk) begin
    s1_payload <= s0_payload;
  end

  //--------------------------------------------------------------------------
  // S1: array reads and line compares
  //--------------------------------------------------------------------------

  // A replay that owns a fill from the write-back buffer reads it here
  always_comb begin
    akm_trk_entry_t owner_trk;
    owner_trk = trk_entry[s1.trk];
    s1_wbb_read = s1.valid && s1.replay && trk_valid[s1.trk] && owner_trk.kind == TRK_FILL &&
        owner_trk.from_wbb && owner_trk.owner == s1.rq_idx;
    s1_wbb_idx = owner_trk.wbb_idx;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2 <= '0;
      s2_trk_match_q <= '0;
      s2_rq_match_q <= '0;
      s2_fill_arrived_q <= 1'b0;
      s2_wbb_ready_q <= 1'b0;
      s2_fill_from_wbb_q <= 1'b0;
    end else begin
      s2 <= s1;
      s2_trk_match_q <= trk_lookup_match;
      s2_rq_match_q <= rq_lookup_match;
      s2_fill_arrived_q <= trk_entry[s1.trk].data_arrived;
      s2_wbb_ready_q <= s1_wbb_read && wbb_has_data[s1_wbb_idx] && !wbb_hold[s1_wbb_idx];
      s2_fill_from_wbb_q <= s1_wbb_read;
    end
  end

  always_ff @(posedge clk) begin
    s2_payload_q <= s1_payload;
  end

  //--------------------------------------------------------------------------
  // S2: compare and decide
  //--------------------------------------------------------------------------

  assign s2_payload = s2.replay ? rq_payload : s2_payload_q;
  assign s2_fill_data = s2_fill_from_wbb_q ? wbb_read_data : fill_buffer_data;
  assign way_probe = is_way_probe_op(s2.ctl.op);

  // Trackers and replay entries, corrected for the decision one cycle ahead
  always_comb begin
    trk_match = s2_trk_match_q & trk_valid;
    if (fwd_trk_valid && fwd_trk_line == s2.ctl.line) begin
      trk_match[fwd_trk_idx] = 1'b1;
    end
    trk_hit = 1'b0;
    trk_idx = '0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (trk_match[i]) begin
        trk_hit = 1'b1;
        trk_idx = TRACKER_W'(i);
      end
    end
  end

  assign trk = trk_entry[trk_idx];

  always_comb begin
    rq_match = s2_rq_match_q & rq_valid;
    if (fwd_rq_valid && fwd_rq_line == s2.ctl.line) begin
      rq_match[fwd_rq_idx] = 1'b1;
    end
    tail_valid = 1'b0;
    tail_idx   = '0;
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      if (rq_match[i] && !rq_has_next[i]) begin
        tail_valid = 1'b1;
        tail_idx   = REPLAY_W'(i);
      end
    end
  end

  assign my_entry = s2.replay ? s2.rq_idx : rq_free_idx;

  // Bank tags
  assign line_tag = bank_tag_of(s2.ctl.line);

  always_comb begin
    hit_way = '0;
    for (int w = 0; w < BANK_WAYS; w++) begin
      way_valid[w] = tag_cur.way[w].state != MESI_I;
      hit_vec[w]   = way_valid[w] && tag_cur.way[w].tag == line_tag;
      if (hit_vec[w]) begin
        hit_way = BANK_WAY_W'(w);
      end
    end
    hit = |hit_vec && !way_probe;
  end

  assign hit_entry = tag_cur.way[hit_way];
  assign allowed_ways = (cfg.way_mask[s2.ctl.tenant] == '0) ? '1 : cfg.way_mask[s2.ctl.tenant];

  akm_plru u_victim (
      .bits(tag_cur.plru),
      .allowed(allowed_ways),
      .free(~way_valid),
      .victim_valid(victim_valid),
      .victim_way(victim_way)
  );

  assign victim_entry = tag_cur.way[victim_way];
  assign victim_dirty = victim_entry.state != MESI_I && victim_entry.dirty;
  assign victim_line  = line_of(BANK_W'(BANK_ID), s2.set, victim_entry.tag);

  // Snoop filter
  always_comb begin
    sf_way = '0;
    sf_free_any = 1'b0;
    sf_free_way = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      sf_vec[w] = (sf_cur.way[w].state != HOST_NONE || sf_cur.way[w].lock) &&
          sf_cur.way[w].tag == line_tag;
      sf_free_vec[w] = sf_cur.way[w].state == HOST_NONE && !sf_cur.way[w].lock;
      sf_evictable[w] = sf_cur.way[w].state != HOST_NONE && !sf_cur.way[w].lock;
      if (sf_vec[w]) begin
        sf_way = BANK_WAY_W'(w);
      end
    end
    for (int w = SF_WAYS - 1; w >= 0; w--) begin
      if (sf_free_vec[w]) begin
        sf_free_any = 1'b1;
        sf_free_way = BANK_WAY_W'(w);
      end
    end
    sf_hit = |sf_vec && !way_probe;
  end

  assign sf_state = sf_cur.way[sf_way].state;

  akm_plru u_sf_victim (
      .bits(sf_cur.plru),
      .allowed(sf_evictable),
      .free('0),
      .victim_valid(sf_victim_valid),
      .victim_way(sf_victim_way)
  );

  assign sf_victim_line = line_of(BANK_W'(BANK_ID), s2.set, sf_cur.way[sf_victim_way].tag);

  // Way probes
  assign probe_way = s2.ctl.line[BANK_SET_W+:BANK_WAY_W];
  assign probe_entry = tag_cur.way[probe_way];
  assign probe_line = line_of(BANK_W'(BANK_ID), s2.set, probe_entry.tag);
  assign probe_in_range = probe_entry.state != MESI_I && probe_line >= cfg.flush_lo &&
      probe_line <= cfg.flush_hi;

  // Write-back buffer compares: own line, bank victim or probed line, and
  // snoop-filter victim
  assign wbb_lookup_line[0] = s2.ctl.line;
  assign wbb_lookup_line[1] = way_probe ? probe_line : victim_line;
  assign wbb_lookup_line[2] = sf_victim_line;

  // Fill owned by this replay
  assign fill_mine = s2.replay && trk_hit && trk.kind == TRK_FILL && trk.owner == s2.rq_idx &&
      trk_idx == s2.trk;
  assign fill_ready = trk.from_wbb ? s2_wbb_ready_q : s2_fill_arrived_q;

  always_comb begin
    akm_trk_entry_t new_trk;
    logic need_data;
    logic [BANK_WAY_W-1:0] sf_slot;
    logic sf_slot_ok;

    done = 1'b0;
    wait_now = 1'b0;
    wait_kind = WAIT_RESOURCE;
    wait_trk = '0;
    wait_ready = 1'b0;
    wait_prev_valid = 1'b0;
    wait_prev_idx = '0;
    tag_new = tag_cur;
    sf_new = sf_cur;
    trk_alloc_valid = 1'b0;
    trk_alloc_idx = tenant_free_idx;
    trk_alloc_entry = '0;
    trk_free_valid = 1'b0;
    trk_free_idx = trk_idx;
    trk_hold_valid = 1'b0;
    claim_valid = 1'b0;
    claim_new = 1'b0;
    claim_idx = '0;
    claim_line = s2.ctl.line;
    claim_probe = 1'b0;
    pin_valid = 1'b0;
    unpin_valid = 1'b0;
    unpin_idx = trk.wbb_idx;
    wbb_release_valid = 1'b0;
    wbb_release_idx = trk.wbb_idx;
    action = '0;
    action.host = s2.host;
    action.set = s2.set;
    action.port = s2.ctl.src[DEV_PORT_W-1:0];
    action.tag = s2.ctl.tag;
    action.line = s2.ctl.line;
    action.be = s2_payload.be;
    stat_hit = 1'b0;
    stat_miss = 1'b0;
    fault_valid = 1'b0;
    fault = '0;
    fault.source = FSRC_BANK0 + FAULT_SRC_W'(BANK_ID);
    fault.tenant = s2.ctl.tenant;
    fault.line = s2.ctl.line;
    probe_done_now = 1'b0;
    new_trk = '0;
    new_trk.line = s2.ctl.line;
    new_trk.tenant = s2.ctl.tenant;
    new_trk.owner = my_entry;
    need_data = 1'b0;
    sf_slot = sf_hit ? sf_way : sf_free_way;
    sf_slot_ok = sf_hit || sf_free_any;

    if (s2.valid) begin
      case (s2.kind)

        // GoAck releases the line held since its grant
        PIPE_GOACK: begin
          done = 1'b1;
          if (trk_hit && trk.kind == TRK_GO_HOLD) begin
            trk_free_valid = 1'b1;
            if (sf_hit) begin
              sf_new.way[sf_way].lock = 1'b0;
            end
          end else begin
            fault_valid = 1'b1;
            fault.kind  = FLT_HOST_UNEXPECTED;
          end
        end

        // Snoop result: update the filter, buffer dirty data, free the tracker
        PIPE_SNOOP_DONE: begin
          done = 1'b1;
          if (trk_hit && (trk.kind == TRK_SNOOP || trk.kind == TRK_SF_EVICT)) begin
            trk_free_valid = 1'b1;
            if (sf_hit) begin
              sf_new.way[sf_way].lock = 1'b0;
              if (s2.snoop_shared && trk.snoop_op == DSNP_DATA) begin
                sf_new.way[sf_way].state = HOST_S;
              end else begin
                sf_new.way[sf_way].state = HOST_NONE;
              end
            end
            if (s2.snoop_dirty && trk.wbb_valid) begin
              action.wbb_write = 1'b1;
              action.wbb_idx   = trk.wbb_idx;
            end else if (trk.wbb_valid) begin
              wbb_release_valid = 1'b1;
            end else if (s2.snoop_dirty) begin
              fault_valid = 1'b1;
              fault.kind  = FLT_HOST_UNEXPECTED;
            end
          end else begin
            fault_valid = 1'b1;
            fault.kind  = FLT_HOST_UNEXPECTED;
          end
        end

        default: begin
          if (!s2.replay && !is_probe_op(s2.ctl.op)) begin
            stat_hit  = hit;
            stat_miss = !hit;
          end

          if (way_probe) begin
            // Way probe: acts only on a valid line inside the flush range
            if (probe_in_range) begin
              if (s2.ctl.op == OP_PRB_FLUSH_WAY && probe_entry.dirty) begin
                if (wbb_lookup_ok[1]) begin
                  done = 1'b1;
                  tag_new.way[probe_way] = '0;
                  claim_valid = 1'b1;
                  claim_new = !wbb_lookup_hit[1];
                  claim_idx = wbb_lookup_hit[1] ? wbb_lookup_idx[1] : wbb_free_idx;
                  claim_line = probe_line;
                  claim_probe = 1'b1;
                  action.data_read = 1'b1;
                  action.way = probe_way;
                  action.wbb_write = 1'b1;
                  action.wbb_from_ram = 1'b1;
                  action.wbb_idx = claim_idx;
                end else begin
                  wait_now = 1'b1;
                end
              end else begin
                done = 1'b1;
                tag_new.way[probe_way] = '0;
                probe_done_now = 1'b1;
              end
            end else begin
              done = 1'b1;
              probe_done_now = 1'b1;
            end

          end else if (s2.replay && rq_prev_valid[s2.rq_idx]) begin
            // An older request to this line went back to wait
            wait_now  = 1'b1;
            wait_kind = WAIT_PREVIOUS;

          end else if (!s2.replay && tail_valid) begin
            wait_now = 1'b1;
            wait_kind = WAIT_PREVIOUS;
            wait_prev_valid = 1'b1;
            wait_prev_idx = tail_idx;

          end else if (trk_hit && !(fill_mine && fill_ready)) begin
            // Line busy, or our own fill not here yet
            wait_now = 1'b1;
            wait_trk = trk_idx;
            if (fill_mine && trk.from_wbb) begin
              wait_kind  = WAIT_RESOURCE;
              wait_ready = wbb_has_data[trk.wbb_idx] && !wbb_hold[trk.wbb_idx];
            end else begin
              wait_kind  = WAIT_TRACKER;
              wait_ready = fill_mine && trk.data_arrived;
            end

          end else if (trk_hit) begin
            // Fill of our own miss
            if (trk.fill_err && !trk.from_wbb) begin
              done = 1'b1;
              trk_free_valid = 1'b1;
              action.err = 1'b1;
              if (sf_hit) begin
                sf_new.way[sf_way].lock = 1'b0;
              end
              case (s2.ctl.op)
                OP_DEV_RD: action.rd_rsp = 1'b1;
                OP_DEV_WR: action.wr_rsp = 1'b1;
                default: begin
                  action.grant = 1'b1;
                  action.grant_op = DRSP_GO_ERR;
                end
              endcase
            end else if (s2.ctl.op == OP_H_RDSHARED || s2.ctl.op == OP_H_RDOWN) begin
              done = 1'b1;
              trk_hold_valid = 1'b1;
              unpin_valid = trk.from_wbb;
              sf_new.way[sf_way].state = (s2.ctl.op == OP_H_RDOWN) ? HOST_E : HOST_S;
              action.grant = 1'b1;
              action.grant_op = (s2.ctl.op == OP_H_RDOWN) ? DRSP_GO_E : DRSP_GO_S;
              action.rsp_from_fill = 1'b1;
            end else if (!victim_dirty || wbb_lookup_ok[1]) begin
              done = 1'b1;
              trk_free_valid = 1'b1;
              unpin_valid = trk.from_wbb;
              if (sf_hit) begin
                sf_new.way[sf_way].lock = 1'b0;
              end
              tag_new.way[victim_way].tag = line_tag;
              tag_new.way[victim_way].tenant = s2.ctl.tenant;
              if (s2.ctl.op == OP_DEV_RD) begin
                tag_new.way[victim_way].state = (sf_hit && sf_state == HOST_S) ? MESI_S : MESI_E;
                tag_new.way[victim_way].dirty = 1'b0;
                action.be = '0;
                action.rd_rsp = 1'b1;
                action.rsp_from_fill = 1'b1;
              end else begin
                tag_new.way[victim_way].state = MESI_M;
                tag_new.way[victim_way].dirty = 1'b1;
                action.wr_rsp = s2.ctl.op == OP_DEV_WR;
                action.grant = s2.ctl.op == OP_H_WRLINE;
                action.grant_op = DRSP_CMP;
              end
              tag_new.plru = plru_touch(tag_cur.plru, victim_way);
              action.way = victim_way;
              action.data_write = 1'b1;
              action.base_fill = 1'b1;
              if (victim_dirty) begin
                claim_valid = 1'b1;
                claim_new = !wbb_lookup_hit[1];
                claim_idx = wbb_lookup_hit[1] ? wbb_lookup_idx[1] : wbb_free_idx;
                claim_line = victim_line;
                action.data_read = 1'b1;
                action.wbb_write = 1'b1;
                action.wbb_from_ram = 1'b1;
                action.wbb_idx = claim_idx;
              end
            end else begin
              wait_now = 1'b1;
              wait_trk = trk_idx;
            end

          end else begin
            case (s2.ctl.op)

              OP_DEV_RD: begin
                if (hit) begin
                  done = 1'b1;
                  tag_new.plru = plru_touch(tag_cur.plru, hit_way);
                  action.data_read = 1'b1;
                  action.way = hit_way;
                  action.rd_rsp = 1'b1;
                end else if (sf_hit && sf_state == HOST_E) begin
                  // Host owns it: BISnpData, then replay
                  need_data = 1'b1;
                  if (quota_ok && tenant_free_any && snoop_room && wbb_lookup_ok[0]) begin
                    new_trk.kind = TRK_SNOOP;
                    new_trk.snoop_op = DSNP_DATA;
                    new_trk.need_snoop = 1'b1;
                    trk_alloc_valid = 1'b1;
                    sf_new.way[sf_way].lock = 1'b1;
                    wait_kind = WAIT_TRACKER;
                    wait_trk = tenant_free_idx;
                  end
                  wait_now = 1'b1;
                end else begin
                  if (quota_ok && tenant_free_any) begin
                    new_trk.kind = TRK_FILL;
                    trk_alloc_valid = 1'b1;
                    if (sf_hit) begin
                      sf_new.way[sf_way].lock = 1'b1;
                    end
                  end
                  wait_now = 1'b1;
                end
              end

              OP_DEV_WR, OP_H_WRLINE: begin
                if (sf_hit) begin
                  // Host copy first goes with BISnpInv
                  need_data = sf_state == HOST_E;
                  if (quota_ok && tenant_free_any && snoop_room &&
                      (!need_data || wbb_lookup_ok[0])) begin
                    new_trk.kind = TRK_SNOOP;
                    new_trk.snoop_op = DSNP_INV;
                    new_trk.need_snoop = 1'b1;
                    trk_alloc_valid = 1'b1;
                    sf_new.way[sf_way].lock = 1'b1;
                    wait_kind = WAIT_TRACKER;
                    wait_trk = tenant_free_idx;
                  end
                  wait_now = 1'b1;
                end else if (hit) begin
                  done = 1'b1;
                  tag_new.way[hit_way].state = MESI_M;
                  tag_new.way[hit_way].dirty = 1'b1;
                  tag_new.plru = plru_touch(tag_cur.plru, hit_way);
                  action.data_read = 1'b1;
                  action.data_write = 1'b1;
                  action.way = hit_way;
                  action.wr_rsp = s2.ctl.op == OP_DEV_WR;
                  action.grant = s2.ctl.op == OP_H_WRLINE;
                  action.grant_op = DRSP_CMP;
                end else if (&s2_payload.be) begin
                  // Full line: allocate without a fill
                  if (!victim_dirty || wbb_lookup_ok[1]) begin
                    done = 1'b1;
                    tag_new.way[victim_way].tag = line_tag;
                    tag_new.way[victim_way].state = MESI_M;
                    tag_new.way[victim_way].dirty = 1'b1;
                    tag_new.way[victim_way].tenant = s2.ctl.tenant;
                    tag_new.plru = plru_touch(tag_cur.plru, victim_way);
                    action.way = victim_way;
                    action.data_write = 1'b1;
                    action.wr_rsp = s2.ctl.op == OP_DEV_WR;
                    action.grant = s2.ctl.op == OP_H_WRLINE;
                    action.grant_op = DRSP_CMP;
                    if (victim_dirty) begin
                      claim_valid = 1'b1;
                      claim_new = !wbb_lookup_hit[1];
                      claim_idx = wbb_lookup_hit[1] ? wbb_lookup_idx[1] : wbb_free_idx;
                      claim_line = victim_line;
                      action.data_read = 1'b1;
                      action.wbb_write = 1'b1;
                      action.wbb_from_ram = 1'b1;
                      action.wbb_idx = claim_idx;
                    end
                  end else begin
                    wait_now = 1'b1;
                  end
                end else begin
                  if (quota_ok && tenant_free_any) begin
                    new_trk.kind = TRK_FILL;
                    trk_alloc_valid = 1'b1;
                  end
                  wait_now = 1'b1;
                end
              end

              OP_H_RDSHARED, OP_H_RDOWN: begin
                need_data = s2.ctl.op == OP_H_RDOWN && hit && hit_entry.dirty;
                if (!quota_ok || !tenant_free_any) begin
                  wait_now = 1'b1;
                end else if (!sf_slot_ok) begin
                  // Filter set full: evict a victim with BISnpInv first
                  wait_now = 1'b1;
                  if (sf_victim_valid && special_free_any && snoop_room &&
                      (sf_cur.way[sf_victim_way].state != HOST_E || wbb_lookup_ok[2])) begin
                    trk_alloc_valid = 1'b1;
                    trk_alloc_idx = special_free_idx;
                    new_trk.kind = TRK_SF_EVICT;
                    new_trk.line = sf_victim_line;
                    new_trk.snoop_op = DSNP_INV;
                    new_trk.need_snoop = 1'b1;
                    sf_new.way[sf_victim_way].lock = 1'b1;
                    wait_kind = WAIT_TRACKER;
                    wait_trk = special_free_idx;
                    if (sf_cur.way[sf_victim_way].state == HOST_E) begin
                      new_trk.wbb_valid = 1'b1;
                      new_trk.wbb_idx = wbb_lookup_hit[2] ? wbb_lookup_idx[2] : wbb_free_idx;
                      claim_valid = 1'b1;
                      claim_new = !wbb_lookup_hit[2];
                      claim_idx = new_trk.wbb_idx;
                      claim_line = sf_victim_line;
                    end
                  end
                end else if (need_data && !wbb_lookup_ok[0]) begin
                  wait_now = 1'b1;
                end else if (hit) begin
                  done = 1'b1;
                  new_trk.kind = TRK_GO_HOLD;
                  trk_alloc_valid = 1'b1;
                  sf_new.way[sf_slot].tag = line_tag;
                  sf_new.way[sf_slot].lock = 1'b1;
                  sf_new.plru = plru_touch(sf_cur.plru, sf_slot);
                  action.data_read = 1'b1;
                  action.way = hit_way;
                  action.grant = 1'b1;
                  if (s2.ctl.op == OP_H_RDSHARED) begin
                    sf_new.way[sf_slot].state = HOST_S;
                    tag_new.way[hit_way].state = MESI_S;
                    action.grant_op = DRSP_GO_S;
                  end else begin
                    sf_new.way[sf_slot].state = HOST_E;
                    tag_new.way[hit_way] = '0;
                    action.grant_op = DRSP_GO_E;
                    if (need_data) begin
                      claim_valid = 1'b1;
                      claim_new = !wbb_lookup_hit[0];
                      claim_idx = wbb_lookup_hit[0] ? wbb_lookup_idx[0] : wbb_free_idx;
                      action.wbb_write = 1'b1;
                      action.wbb_from_ram = 1'b1;
                      action.wbb_idx = claim_idx;
                    end
                  end
                end else begin
                  // Miss: fill without allocating, the filter slot reserved now
                  wait_now = 1'b1;
                  new_trk.kind = TRK_FILL;
                  trk_alloc_valid = 1'b1;
                  sf_new.way[sf_slot].tag = line_tag;
                  sf_new.way[sf_slot].lock = 1'b1;
                  sf_new.way[sf_slot].state = sf_hit ? sf_state : HOST_NONE;
                  sf_new.plru = plru_touch(sf_cur.plru, sf_slot);
                end
              end

              OP_H_DIRTYEVICT: begin
                if (sf_hit && sf_state == HOST_E) begin
                  if (wbb_lookup_ok[0]) begin
                    done = 1'b1;
                    sf_new.way[sf_way] = '0;
                    claim_valid = 1'b1;
                    claim_new = !wbb_lookup_hit[0];
                    claim_idx = wbb_lookup_hit[0] ? wbb_lookup_idx[0] : wbb_free_idx;
                    action.wbb_write = 1'b1;
                    action.wbb_idx = claim_idx;
                    action.grant = 1'b1;
                    action.grant_op = DRSP_CMP;
                  end else begin
                    wait_now = 1'b1;
                  end
                end else begin
                  // Not the owner: the data is dropped
                  done = 1'b1;
                  action.grant = 1'b1;
                  action.grant_op = DRSP_CMP;
                  if (sf_hit) begin
                    sf_new.way[sf_way] = '0;
                    fault_valid = 1'b1;
                    fault.kind = FLT_HOST_UNEXPECTED;
                  end
                end
              end

              OP_H_CLEANEVICT: begin
                done = 1'b1;
                action.grant = 1'b1;
                action.grant_op = DRSP_CMP;
                if (sf_hit) begin
                  sf_new.way[sf_way] = '0;
                end
              end

              OP_PRB_FLUSH_LINE, OP_PRB_INV_LINE: begin
                if (hit && s2.ctl.op == OP_PRB_FLUSH_LINE && hit_entry.dirty) begin
                  if (wbb_lookup_ok[0]) begin
                    done = 1'b1;
                    tag_new.way[hit_way] = '0;
                    claim_valid = 1'b1;
                    claim_new = !wbb_lookup_hit[0];
                    claim_idx = wbb_lookup_hit[0] ? wbb_lookup_idx[0] : wbb_free_idx;
                    claim_probe = 1'b1;
                    action.data_read = 1'b1;
                    action.way = hit_way;
                    action.wbb_write = 1'b1;
                    action.wbb_from_ram = 1'b1;
                    action.wbb_idx = claim_idx;
                  end else begin
                    wait_now = 1'b1;
                  end
                end else begin
                  done = 1'b1;
                  probe_done_now = 1'b1;
                  if (hit) begin
                    tag_new.way[hit_way] = '0;
                  end
                end
              end

              default: begin
                done = 1'b1;
              end
            endcase
          end

          // New tracker for a miss or snoop
          if (trk_alloc_valid && new_trk.kind == TRK_FILL) begin
            new_trk.from_wbb = wbb_lookup_hit[0];
            new_trk.wbb_idx = wbb_lookup_idx[0];
            new_trk.need_fill = !wbb_lookup_hit[0];
            pin_valid = wbb_lookup_hit[0];
            wait_trk = tenant_free_idx;
            if (wbb_lookup_hit[0]) begin
              wait_kind  = WAIT_RESOURCE;
              wait_ready = wbb_has_data[wbb_lookup_idx[0]] && !wbb_hold[wbb_lookup_idx[0]];
            end else begin
              wait_kind = WAIT_TRACKER;
            end
          end
          if (trk_alloc_valid && new_trk.kind == TRK_SNOOP && need_data) begin
            new_trk.wbb_valid = 1'b1;
            new_trk.wbb_idx = wbb_lookup_hit[0] ? wbb_lookup_idx[0] : wbb_free_idx;
            claim_valid = 1'b1;
            claim_new = !wbb_lookup_hit[0];
            claim_idx = new_trk.wbb_idx;
          end
        end
      endcase
    end

    trk_alloc_entry = new_trk;
  end

  assign rq_insert_valid  = s2.valid && s2.kind == PIPE_REQUEST && wait_now && !s2.replay;
  assign rq_requeue_valid = s2.valid && s2.kind == PIPE_REQUEST && wait_now && s2.replay;
  assign rq_release_valid = s2.valid && s2.kind == PIPE_REQUEST && done && s2.replay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_trk_valid <= 1'b0;
      fwd_trk_idx <= '0;
      fwd_trk_line <= '0;
      fwd_rq_valid <= 1'b0;
      fwd_rq_idx <= '0;
      fwd_rq_line <= '0;
    end else begin
      fwd_trk_valid <= trk_alloc_valid;
      fwd_trk_idx <= trk_alloc_idx;
      fwd_trk_line <= trk_alloc_entry.line;
      fwd_rq_valid <= rq_insert_valid;
      fwd_rq_idx <= rq_free_idx;
      fwd_rq_line <= s2.ctl.line;
    end
  end

  //--------------------------------------------------------------------------
  // S3 and S4: data array, write-back buffer and answers
  //--------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_action <= '0;
      s4_action <= '0;
    end else begin
      s3_action <= action;
      s3_action.valid <= s2.valid && (done || wait_now);
      s4_action <= s3_action;
    end
  end

  always_ff @(posedge clk) begin
    s3_payload   <= s2_payload;
    s3_fill_data <= s2_fill_data;
    s4_payload   <= s3_payload;
    s4_fill_data <= s3_fill_data;
  end

  logic [DATA_W-1:0] ram_rdata[DATA_SUBBANKS];
  logic [DATA_W-1:0] s4_ram_data;
  logic [DATA_W-1:0] s4_base;
  logic [DATA_W-1:0] s4_merged;
  logic [DATA_W-1:0] s4_answer;

  assign s4_ram_data = ram_rdata[s4_action.way[BANK_WAY_W-1-:2]];
  assign s4_base = s4_action.base_fill ? s4_fill_data : s4_ram_data;
  assign s4_merged = merge_bytes(s4_base, s4_payload.data, s4_action.be);
  assign s4_answer = s4_action.rsp_from_fill ? s4_fill_data : s4_ram_data;

  for (genvar g = 0; g < DATA_SUBBANKS; g++) begin : g_data
    logic read_here;
    logic write_here;

    assign read_here = s3_action.valid && s3_action.data_read &&
        s3_action.way[BANK_WAY_W-1-:2] == 2'(g);
    assign write_here = s4_action.valid && s4_action.data_write &&
        s4_action.way[BANK_WAY_W-1-:2] == 2'(g);

    akm_ram_sp #(
        .WIDTH(DATA_W),
        .DEPTH(DATA_DEPTH)
    ) u_data (
        .clk(clk),
        .en(read_here || write_here),
        .we(write_here),
        .addr(write_here ? {s4_action.set, s4_action.way[1:0]} :
                           {s3_action.set, s3_action.way[1:0]}),
        .wdata(s4_merged),
        .rdata(ram_rdata[g])
    );
  end

  assign wbb_write_valid = s4_action.valid && s4_action.wbb_write;
  assign wbb_write_data = s4_action.wbb_from_ram ? s4_ram_data : s4_payload.data;

  // Answers
  assign grant_push = s4_action.valid && s4_action.grant;
  assign grant.opcode = s4_action.grant_op;
  assign grant.line = s4_action.line;
  assign grant.data = (s4_action.grant_op == DRSP_GO_S || s4_action.grant_op == DRSP_GO_E) ?
      s4_answer : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid <= '0;
      wr_valid <= '0;
    end else begin
      rd_valid <= '0;
      wr_valid <= '0;
      if (s4_action.valid && s4_action.rd_rsp) begin
        rd_valid[s4_action.port] <= 1'b1;
      end
      if (s4_action.valid && s4_action.wr_rsp) begin
        wr_valid[s4_action.port] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    rd_rsp.tag  <= s4_action.tag;
    rd_rsp.err  <= s4_action.err;
    rd_rsp.data <= s4_action.err ? '0 : s4_answer;
    wr_rsp.tag  <= s4_action.tag;
    wr_rsp.err  <= s4_action.err;
  end

  assign stat_tenant = s2.ctl.tenant;

endmodule
