// S3 of the bank pipeline: the decision for one op. It takes the compares of
// S2 and the tracker, replay and write-back buffer state and says what happens
// to the line: the new tag and filter sets, tracker and buffer changes, the
// work for the data stages, or a wait in the replay queue. Here we keep the
// per-line order, the waits, way probes and the fill of an op's own miss, and
// akm_bank_decide_op decides host messages and a request with nothing ahead.
module akm_bank_decide
  import akm_pkg::*;
  import akm_bank_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input akm_pipe_op_t              op,
    input logic         [STRB_W-1:0] be,
    input akm_lookup_t               lookup,
    input akm_tag_set_t              tag_cur,
    input akm_sf_set_t               sf_cur,

    // Trackers, replay entries and buffer entries as seen now
    input logic                           trk_hit,
    input logic           [TRACKER_W-1:0] trk_idx,
    input akm_trk_entry_t                 trk_entry       [TRACKERS],
    input logic                           fill_arrived_q,
    input logic                           wbb_fill_ready_q,
    input logic                           tenant_free_any,
    input logic           [TRACKER_W-1:0] tenant_free_idx,
    input logic                           special_free_any,
    input logic           [TRACKER_W-1:0] special_free_idx,
    input logic                           quota_ok,
    input logic                           snoop_room,

    input logic [REPLAY_ENTRIES-1:0] rq_prev_valid,
    input logic                      tail_valid,
    input logic [      REPLAY_W-1:0] tail_idx,

    input logic                   wbb_hit       [3],
    input logic [      WBB_W-1:0] wbb_idx       [3],
    input logic                   wbb_ok        [3],
    input logic [WBB_ENTRIES-1:0] wbb_has_data,
    input logic [WBB_ENTRIES-1:0] wbb_hold,
    input logic [WBB_ENTRIES-1:0] wbb_acked,
    input logic [WBB_ENTRIES-1:0] wbb_fault_wait,
    input logic                   buffer_starved,
    input logic                   wbb_free_any,
    input logic [      WBB_W-1:0] wbb_free_idx,

    // Data sub-bank written by the op ahead while this op reads
    input logic       data_busy,
    input logic [1:0] data_busy_group,

    // Fence match from S2, and a taken flip request register
    input logic fenced,
    input logic flip_req_busy,

    output akm_decision_t decision,
    output logic          mshr_wait,
    output logic          entry_short
);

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

  logic way_probe;
  logic [BANK_TAG_W-1:0] line_tag;
  logic hit;
  logic [BANK_WAY_W-1:0] hit_way;
  logic [BANK_WAY_W-1:0] victim_way;
  logic victim_dirty;
  logic [LINE_ADDR_W-1:0] victim_line;
  logic sf_hit;
  logic [BANK_WAY_W-1:0] sf_way;
  akm_host_state_e sf_state;
  logic [BANK_WAY_W-1:0] probe_way;
  logic [LINE_ADDR_W-1:0] probe_line;

  akm_trk_entry_t trk;
  logic fill_mine;
  logic fill_ready;

  logic port_conflict;
  logic victim_spare;
  logic fills_line;
  logic [WBB_ENTRIES-1:0] pin_wait;
  logic pin_held;
  logic host_access;
  logic fence_park;
  logic release_reservation;
  akm_op_decision_t op_decision;
  logic op_mshr_wait;

  assign way_probe = is_way_probe_op(op.ctl.op);
  assign line_tag = bank_tag_of(op.ctl.line);
  assign hit = lookup.hit;
  assign hit_way = lookup.hit_way;
  assign victim_way = lookup.victim_way;
  assign victim_dirty = lookup.victim_dirty;
  assign victim_line = lookup.victim_line;
  assign sf_hit = lookup.sf_hit;
  assign sf_way = lookup.sf_way;
  assign sf_state = sf_cur.way[sf_way].state;
  assign probe_way = lookup.probe_way;
  assign probe_line = lookup.probe_line;

  assign trk = trk_entry[trk_idx];
  assign host_access = is_host_access_op(op.ctl.op);

  // Ops that wait while a flip holds their page. Device hits on E or M lines
  // go on, so the drain can finish.
  always_comb begin
    fence_park = 1'b0;
    if (fenced && !op.fill) begin
      case (op.ctl.op)
        OP_H_RDSHARED, OP_H_RDOWN, OP_H_WRLINE: fence_park = 1'b1;
        OP_DEV_RD: fence_park = !hit;
        OP_DEV_WR: fence_park = !hit || tag_cur.way[hit_way].state == MESI_S;
        default: fence_park = 1'b0;
      endcase
    end
  end
  assign trk_hold_idx = trk_idx;

  assign pin_idx = wbb_idx[0];

  // A fill issued again by its own tracker
  assign fill_mine = op.fill && trk_hit && trk.kind == TRK_FILL && trk_idx == op.trk;
  assign fill_ready = trk.from_wbb ? wbb_fill_ready_q : fill_arrived_q;

  // A fill of a buffered line whose B is in may take the entry kept back
  // from wbb_ok
  assign victim_spare = wbb_hit[0] && wbb_acked[wbb_idx[0]] && !wbb_hit[1] && wbb_free_any;

  // A device miss or WrLine miss of a line whose write-back failed waits for
  // the scrub. Its fill would pin the failed entry and could then wait for a
  // victim entry while the scrub waits for it.
  always_comb begin
    case (op.ctl.op)
      OP_DEV_RD, OP_H_WRLINE: fills_line = 1'b1;
      OP_DEV_WR: fills_line = !(&be);
      default: fills_line = 1'b0;
    endcase
  end

  // While the buffer is starved, a device read, partial device write or WrLine
  // miss also waits if its line's entry has no B yet. The fills that already
  // pin entries drain through the kept entry, and the next B of an unpinned
  // entry frees a second one for the op that went short. A read held here can
  // meet a failed write-back and then fills after the scrub, from memory.
  assign pin_wait = wbb_fault_wait | ({WBB_ENTRIES{buffer_starved}} & ~wbb_acked);
  assign pin_held = fills_line && !hit && wbb_hit[0] && pin_wait[wbb_idx[0]];

  // The op ahead writes this sub-bank while this op would use it
  always_comb begin
    if (way_probe) begin
      port_conflict = probe_way[BANK_WAY_W-1-:2] == data_busy_group;
    end else begin
      port_conflict = victim_way[BANK_WAY_W-1-:2] == data_busy_group ||
          (hit && hit_way[BANK_WAY_W-1-:2] == data_busy_group);
    end
    port_conflict = port_conflict && data_busy;
  end

  // The line's own buffer entry if it has one, otherwise a free one
  function automatic akm_wbb_claim_t claim_at(input logic [1:0] slot,
                                              input logic [LINE_ADDR_W-1:0] line,
                                              input logic [TENANT_W-1:0] tenant);
    akm_wbb_claim_t result;
    result.valid = 1'b1;
    result.allocate = !wbb_hit[slot];
    result.idx = wbb_hit[slot] ? wbb_idx[slot] : wbb_free_idx;
    result.line = line;
    result.tenant = tenant;
    result.probe = 1'b0;
    return result;
  endfunction
  akm_bank_decide_op #(
      .BANK_ID(BANK_ID)
  ) u_op (
      .op(op),
      .be(be),
      .lookup(lookup),
      .tag_cur(tag_cur),
      .sf_cur(sf_cur),
      .trk_hit(trk_hit),
      .trk_idx(trk_idx),
      .trk(trk),
      .tenant_free_any(tenant_free_any),
      .tenant_free_idx(tenant_free_idx),
      .special_free_any(special_free_any),
      .special_free_idx(special_free_idx),
      .quota_ok(quota_ok),
      .snoop_room(snoop_room),
      .wbb_hit(wbb_hit),
      .wbb_idx(wbb_idx),
      .wbb_ok(wbb_ok),
      .wbb_free_idx(wbb_free_idx),
      .flip_req_busy(flip_req_busy),
      .decision(op_decision),
      .mshr_wait(op_mshr_wait)
  );

  always_comb begin
    akm_trk_entry_t new_trk;

    done = 1'b0;
    wait_now = 1'b0;
    wait_kind = WAIT_RESOURCE;
    wait_trk = trk_idx;
    wait_ready = 1'b0;
    wait_prev_valid = 1'b0;
    wait_prev_idx = '0;
    tag_new = tag_cur;
    sf_new = sf_cur;
    trk_alloc_valid = 1'b0;
    trk_alloc_idx = tenant_free_idx;
    trk_free_valid = 1'b0;
    trk_free_idx = trk_idx;
    trk_hold_valid = 1'b0;
    trk_update_valid = 1'b0;
    trk_update_entry = trk;
    payload_save = 1'b0;
    payload_idx = trk_alloc_idx[MSHR_W-1:0];
    claim = '0;
    pin_valid = 1'b0;
    unpin_valid = 1'b0;
    unpin_idx = trk.wbb_idx;
    release_valid = 1'b0;
    release_idx = trk.wbb_idx;
    action = '0;
    action.host = op.host;
    action.set = op.set;
    action.port = op.ctl.src[DEV_PORT_W-1:0];
    action.tag = op.ctl.tag;
    action.line = op.ctl.line;
    action.be = be;
    stat_hit = 1'b0;
    stat_miss = 1'b0;
    fault_valid = 1'b0;
    fault = '0;
    fault.source = FSRC_BANK0 + FAULT_SRC_W'(BANK_ID);
    fault.tenant = op.ctl.tenant;
    fault.line = op.ctl.line;
    probe_done_now = 1'b0;
    flip_ask = 1'b0;
    release_reservation = 1'b0;
    mshr_wait = 1'b0;
    entry_short = 1'b0;
    new_trk = '0;
    new_trk.op = op.ctl.op;
    new_trk.src = op.ctl.src;
    new_trk.line = op.ctl.line;
    new_trk.tenant = op.ctl.tenant;
    new_trk.tag = op.ctl.tag;
    new_trk.bias_logged = op.bias_logged;

    if (op.valid) begin
      case (op.kind)

        // Host messages and write-back scrubs
        PIPE_GOACK, PIPE_SNOOP_DONE, PIPE_SCRUB: begin
          {
            done,
            wait_now,
            wait_kind,
            wait_trk,
            wait_ready,
            tag_new,
            sf_new,
            trk_alloc_valid,
            trk_alloc_idx,
            new_trk,
            trk_free_valid,
            trk_update_valid,
            trk_update_entry,
            payload_save,
            payload_idx,
            claim,
            pin_valid,
            release_valid,
            action,
            flip_ask,
            release_reservation,
            probe_done_now,
            fault_valid,
            fault
          } = op_decision;
        end

        default: begin
          if (!op.replay && !op.fill && !op.park && !is_probe_op(op.ctl.op)) begin
            stat_hit  = hit;
            stat_miss = !hit;
          end

          if (op.park_failed) begin
            // Its flip to host bias failed, so it ends like a failed fill
            done = 1'b1;
            action.err = 1'b1;
            action.grant = 1'b1;
            action.grant_op = DRSP_GO_ERR;

          end else if (way_probe) begin
            // Way probe: acts only on a valid line inside the flush range
            if (lookup.probe_in_range) begin
              if (op.ctl.op == OP_PRB_FLUSH_WAY && tag_cur.way[probe_way].dirty) begin
                if (port_conflict) begin
                  wait_now   = 1'b1;
                  wait_ready = 1'b1;
                end else if (wbb_ok[1]) begin
                  done = 1'b1;
                  tag_new.way[probe_way] = '0;
                  claim = claim_at(1, probe_line, tag_cur.way[probe_way].tenant);
                  claim.probe = 1'b1;
                  action.data_read = 1'b1;
                  action.way = probe_way;
                  action.wbb_write = 1'b1;
                  action.wbb_from_ram = 1'b1;
                  action.wbb_idx = claim.idx;
                end else begin
                  wait_now = 1'b1;
                  entry_short = 1'b1;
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

          end else if (op.replay && rq_prev_valid[op.rq_idx]) begin
            // An older request to this line went back to wait
            wait_now  = 1'b1;
            wait_kind = WAIT_PREVIOUS;

          end else if (!op.replay && !op.fill && tail_valid && !is_probe_op(op.ctl.op)) begin
            wait_now = 1'b1;
            wait_kind = WAIT_PREVIOUS;
            wait_prev_valid = 1'b1;
            wait_prev_idx = tail_idx;

          end else if (port_conflict) begin
            // Comes straight back, keeping its tracker if it has one
            wait_now   = 1'b1;
            wait_ready = 1'b1;

          end else if (trk_hit && !(fill_mine && fill_ready)) begin
            // Line busy, or buffered fill data not written yet
            wait_now = 1'b1;
            if (fill_mine) begin
              wait_ready = trk.from_wbb && wbb_has_data[trk.wbb_idx] && !wbb_hold[trk.wbb_idx];
            end else begin
              wait_kind = WAIT_TRACKER;
            end

          end else if (fence_park) begin
            // Parked until the flip's wake, a device op in its replay entry
            // and a host op in the park array. An op that meets a transaction
            // on its line waits for it first, so reads behind a miss that
            // started before the fence drain with it.
            wait_now = 1'b1;
            wait_kind = WAIT_FLIP;
            release_reservation = host_access;

          end else if (trk_hit) begin
            // Fill of our own miss
            if (trk.fill_err && (!trk.from_wbb || trk.bias_only)) begin
              done = 1'b1;
              trk_free_valid = 1'b1;
              unpin_valid = trk.from_wbb;
              action.err = 1'b1;
              fault_valid = 1'b1;
              fault.kind = FLT_FILL_ERR;
              if (sf_hit) begin
                sf_new.way[sf_way].lock = 1'b0;
              end
              case (op.ctl.op)
                OP_DEV_RD: action.rd_rsp = 1'b1;
                OP_DEV_WR: action.wr_rsp = 1'b1;
                default: begin
                  action.grant = 1'b1;
                  action.grant_op = DRSP_GO_ERR;
                end
              endcase
            end else if (host_access && trk.bias_dev) begin
              // On a device-biased page the request frees its tracker, filter
              // slot and pin and moves to the park array
              wait_now = 1'b1;
              wait_kind = WAIT_FLIP;
              trk_free_valid = 1'b1;
              unpin_valid = trk.from_wbb;
              if (sf_hit) begin
                sf_new.way[sf_way].lock = 1'b0;
              end
              flip_ask = !flip_req_busy;
              fault_valid = !op.bias_logged;
              fault.kind = FLT_HOST_BIAS;
            end else if (op.ctl.op == OP_H_RDSHARED || op.ctl.op == OP_H_RDOWN) begin
              done = 1'b1;
              trk_hold_valid = 1'b1;
              unpin_valid = trk.from_wbb;
              sf_new.way[sf_way].state = (op.ctl.op == OP_H_RDOWN) ? HOST_E : HOST_S;
              sf_new.way[sf_way].tenant = op.ctl.tenant;
              action.grant = 1'b1;
              action.grant_op = (op.ctl.op == OP_H_RDOWN) ? DRSP_GO_E : DRSP_GO_S;
              action.rsp_from_fill = 1'b1;
            end else if (!victim_dirty || wbb_ok[1] || victim_spare) begin
              done = 1'b1;
              trk_free_valid = 1'b1;
              unpin_valid = trk.from_wbb;
              if (sf_hit) begin
                sf_new.way[sf_way].lock = 1'b0;
              end
              tag_new.way[victim_way].tag = line_tag;
              tag_new.way[victim_way].tenant = op.ctl.tenant;
              // Snoop data comes from a host copy, so its page is host-biased
              tag_new.way[victim_way].bias_known = trk.bias_valid || trk.from_payload;
              tag_new.way[victim_way].bias_dev = trk.bias_dev && !trk.from_payload;
              if (op.ctl.op == OP_DEV_RD) begin
                if (sf_hit && sf_state == HOST_S) begin
                  tag_new.way[victim_way].state = MESI_S;
                end else begin
                  tag_new.way[victim_way].state = trk.from_payload ? MESI_M : MESI_E;
                end
                tag_new.way[victim_way].dirty = trk.from_payload;
                action.be = '0;
                action.rd_rsp = 1'b1;
                action.rsp_from_fill = 1'b1;
              end else begin
                tag_new.way[victim_way].state = MESI_M;
                tag_new.way[victim_way].dirty = 1'b1;
                // Snoop data installed for a waiting write answers nothing
                action.wr_rsp = op.ctl.op == OP_DEV_WR && !trk.from_payload;
                action.grant = op.ctl.op == OP_H_WRLINE && !trk.from_payload;
                action.grant_op = DRSP_CMP;
              end
              tag_new.plru = plru_touch(tag_cur.plru, victim_way);
              action.way = victim_way;
              action.data_write = 1'b1;
              action.base_fill = 1'b1;
              if (victim_dirty) begin
                claim = claim_at(1, victim_line, tag_cur.way[victim_way].tenant);
                action.data_read = 1'b1;
                action.wbb_write = 1'b1;
                action.wbb_from_ram = 1'b1;
                action.wbb_idx = claim.idx;
              end
            end else begin
              wait_now = 1'b1;
              entry_short = !trk.from_wbb;
            end

          end else if (pin_held) begin
            wait_now = 1'b1;

          end else begin
            mshr_wait = op_mshr_wait;
            {
              done,
              wait_now,
              wait_kind,
              wait_trk,
              wait_ready,
              tag_new,
              sf_new,
              trk_alloc_valid,
              trk_alloc_idx,
              new_trk,
              trk_free_valid,
              trk_update_valid,
              trk_update_entry,
              payload_save,
              payload_idx,
              claim,
              pin_valid,
              release_valid,
              action,
              flip_ask,
              release_reservation,
              probe_done_now,
              fault_valid,
              fault
            } = op_decision;
            // Tracker and filter waits are counted here too, which only
            // holds pinning misses back a little longer
            entry_short = wait_now && wait_kind == WAIT_RESOURCE && !wait_ready && !op_mshr_wait;
          end

          // New fill tracker: it keeps the request and its payload. A host
          // request always asks the lane, for the data or, when the data is
          // in the buffer or the line is written whole, for the bias alone.
          if (trk_alloc_valid && new_trk.kind == TRK_FILL) begin
            new_trk.from_wbb = wbb_hit[0];
            new_trk.wbb_idx = wbb_idx[0];
            new_trk.need_fill = !wbb_hit[0] || host_access;
            new_trk.bias_only = host_access && (wbb_hit[0] || (op.ctl.op == OP_H_WRLINE && &be));
            pin_valid = wbb_hit[0];
            payload_save = 1'b1;
          end

          // A filter way kept for a parked host request is given up, so a
          // device write cannot snoop the host for it while the page flips.
          // With no tracker on the line, a locked way in HOST_NONE is such
          // a reservation.
          if (release_reservation && sf_hit && sf_state == HOST_NONE) begin
            sf_new.way[sf_way].lock = 1'b0;
          end
        end
      endcase
    end

    trk_alloc_entry = new_trk;
  end

  // A host request logs HOST_BIAS once, not again when it asks after a wake
  assign bias_logged = op.bias_logged || (fault_valid && fault.kind == FLT_HOST_BIAS);

  assign decision = {
    done,
    wait_now,
    wait_kind,
    wait_trk,
    wait_ready,
    wait_prev_valid,
    wait_prev_idx,
    tag_new,
    sf_new,
    trk_alloc_valid,
    trk_alloc_idx,
    trk_alloc_entry,
    trk_free_valid,
    trk_free_idx,
    trk_hold_valid,
    trk_hold_idx,
    trk_update_valid,
    trk_update_entry,
    payload_save,
    payload_idx,
    claim,
    pin_valid,
    pin_idx,
    unpin_valid,
    unpin_idx,
    release_valid,
    release_idx,
    action,
    flip_ask,
    bias_logged,
    stat_hit,
    stat_miss,
    probe_done_now,
    fault_valid,
    fault
  };

endmodule
