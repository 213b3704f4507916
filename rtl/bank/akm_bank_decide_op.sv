// The part of the S3 decision that needs no wait: host GoAck and snoop
// results, write-back scrubs, and a request with nothing ahead of it on its
// line. A host request
// has its page bias checked first, then every op is decided from the tag and
// filter sets and the free trackers and buffer entries.
module akm_bank_decide_op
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

    input logic                           trk_hit,
    input logic           [TRACKER_W-1:0] trk_idx,
    input akm_trk_entry_t                 trk,
    input logic                           tenant_free_any,
    input logic           [TRACKER_W-1:0] tenant_free_idx,
    input logic                           special_free_any,
    input logic           [TRACKER_W-1:0] special_free_idx,
    input logic                           quota_ok,
    input logic                           snoop_room,

    input logic             wbb_hit     [3],
    input logic [WBB_W-1:0] wbb_idx     [3],
    input logic             wbb_ok      [3],
    input logic [WBB_W-1:0] wbb_free_idx,

    input logic flip_req_busy,

    output akm_op_decision_t decision,
    output logic             mshr_wait
);

  logic [BANK_TAG_W-1:0] line_tag;
  logic hit;
  logic [BANK_WAY_W-1:0] hit_way;
  logic [BANK_WAY_W-1:0] victim_way;
  logic victim_dirty;
  logic [LINE_ADDR_W-1:0] victim_line;
  logic sf_hit;
  logic [BANK_WAY_W-1:0] sf_way;
  akm_host_state_e sf_state;
  akm_host_state_e sf_victim_state;
  logic [LINE_ADDR_W-1:0] sf_victim_line;
  logic host_access;
  logic hit_bias_known;
  logic hit_bias_dev;
  logic flip_dev;

  assign line_tag = bank_tag_of(op.ctl.line);
  assign hit = lookup.hit;
  assign hit_way = lookup.hit_way;
  assign victim_way = lookup.victim_way;
  assign victim_dirty = lookup.victim_dirty;
  assign victim_line = lookup.victim_line;
  assign sf_hit = lookup.sf_hit;
  assign sf_way = lookup.sf_way;
  assign sf_state = sf_cur.way[sf_way].state;
  assign sf_victim_state = sf_cur.way[lookup.sf_victim_way].state;
  assign sf_victim_line = lookup.sf_victim_line;
  assign host_access = is_host_access_op(op.ctl.op);
  assign hit_bias_known = hit && tag_cur.way[hit_way].bias_known;
  assign hit_bias_dev = hit && tag_cur.way[hit_way].bias_dev;
  assign flip_dev = op.ctl.op == OP_PRB_FLIP_DEV;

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

  always_comb begin
    logic done;
    logic wait_now;
    akm_wait_e wait_kind;
    logic [TRACKER_W-1:0] wait_trk;
    logic wait_ready;
    akm_tag_set_t tag_new;
    akm_sf_set_t sf_new;
    logic trk_alloc_valid;
    logic [TRACKER_W-1:0] trk_alloc_idx;
    logic trk_free_valid;
    logic trk_update_valid;
    akm_trk_entry_t trk_update_entry;
    logic payload_save;
    logic [MSHR_W-1:0] payload_idx;
    akm_wbb_claim_t claim;
    logic pin_valid;
    logic release_valid;
    akm_data_action_t action;
    logic flip_ask;
    logic release_reservation;
    logic probe_done_now;
    logic fault_valid;
    akm_fault_t fault;
    akm_trk_entry_t new_trk;
    logic need_data;
    logic [BANK_WAY_W-1:0] sf_slot;
    logic sf_slot_ok;

    // The defaults must stay the same as in akm_bank_decide, which takes this
    // result whole in place of its own
    done = 1'b0;
    wait_now = 1'b0;
    wait_kind = WAIT_RESOURCE;
    wait_trk = trk_idx;
    wait_ready = 1'b0;
    tag_new = tag_cur;
    sf_new = sf_cur;
    trk_alloc_valid = 1'b0;
    trk_alloc_idx = tenant_free_idx;
    trk_free_valid = 1'b0;
    trk_update_valid = 1'b0;
    trk_update_entry = trk;
    payload_save = 1'b0;
    payload_idx = trk_alloc_idx[MSHR_W-1:0];
    claim = '0;
    pin_valid = 1'b0;
    release_valid = 1'b0;
    action = '0;
    action.host = op.host;
    action.set = op.set;
    action.port = op.ctl.src[DEV_PORT_W-1:0];
    action.tag = op.ctl.tag;
    action.line = op.ctl.line;
    action.be = be;
    fault_valid = 1'b0;
    fault = '0;
    fault.source = FSRC_BANK0 + FAULT_SRC_W'(BANK_ID);
    fault.tenant = op.ctl.tenant;
    fault.line = op.ctl.line;
    probe_done_now = 1'b0;
    flip_ask = 1'b0;
    release_reservation = 1'b0;
    new_trk = '0;
    new_trk.op = op.ctl.op;
    new_trk.src = op.ctl.src;
    new_trk.line = op.ctl.line;
    new_trk.tenant = op.ctl.tenant;
    new_trk.tag = op.ctl.tag;
    new_trk.bias_logged = op.bias_logged;
    need_data = 1'b0;
    mshr_wait = 1'b0;
    sf_slot = sf_hit ? sf_way : lookup.sf_free_way;
    sf_slot_ok = sf_hit || lookup.sf_free_any;

    if (op.valid) begin
      case (op.kind)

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

        // Scrub of a failed write-back: a clean bank copy may hold the lost
        // data, so it goes. A dirty one is newer and stays. A host copy listed
        // in the filter is back-invalidated by a tracker of its own, and the
        // scrub ends with that snoop.
        PIPE_SCRUB: begin
          if (trk_hit) begin
            wait_now = 1'b1;
          end else if (sf_hit && sf_state != HOST_NONE) begin
            if (special_free_any && snoop_room) begin
              done = 1'b1;
              trk_alloc_valid = 1'b1;
              trk_alloc_idx = special_free_idx;
              new_trk.kind = TRK_SCRUB;
              new_trk.snoop_op = DSNP_INV;
              new_trk.need_snoop = 1'b1;
              new_trk.wbb_valid = 1'b1;
              new_trk.wbb_idx = wbb_idx[0];
              sf_new.way[sf_way].lock = 1'b1;
              claim = claim_at(0, op.ctl.line, sf_cur.way[sf_way].tenant);
            end else begin
              wait_now = 1'b1;
            end
          end else begin
            done = 1'b1;
            fault_valid = 1'b1;
            fault.kind = FLT_WB_ERR;
          end
          if (done && hit && !tag_cur.way[hit_way].dirty) begin
            tag_new.way[hit_way] = '0;
          end
        end

        // Snoop result: update the filter, buffer dirty data, free the tracker
        PIPE_SNOOP_DONE: begin
          done = 1'b1;
          if (trk_hit && trk.kind == TRK_SCRUB) begin
            // The host's dirty data is newer than the lost write and goes
            // into the same entry, which writes it back as usual
            trk_free_valid = 1'b1;
            if (sf_hit) begin
              sf_new.way[sf_way].lock  = 1'b0;
              sf_new.way[sf_way].state = HOST_NONE;
            end
            if (op.snoop_dirty) begin
              action.wbb_write = 1'b1;
              action.wbb_idx   = trk.wbb_idx;
            end else begin
              release_valid = 1'b1;
            end
            fault_valid = 1'b1;
            fault.kind = FLT_WB_ERR;
            fault.tenant = trk.tenant;
          end else if (trk_hit && (trk.kind == TRK_SNOOP || trk.kind == TRK_SF_EVICT)) begin
            if (sf_hit) begin
              sf_new.way[sf_way].lock = 1'b0;
              if (op.snoop_shared && trk.snoop_op == DSNP_DATA) begin
                sf_new.way[sf_way].state = HOST_S;
              end else begin
                sf_new.way[sf_way].state = HOST_NONE;
              end
              // The evicted way stays locked for the request that evicted
              // it, so no other host request in the set can take it first
              if (trk.kind == TRK_SF_EVICT) begin
                sf_new.way[sf_way].tag = trk.reserve_tag;
                sf_new.way[sf_way].lock = 1'b1;
                sf_new.way[sf_way].tenant = trk.tenant;
              end
            end
            if (trk.kind == TRK_SNOOP && trk.snoop_op == DSNP_DATA) begin
              // A device read's snoop turns into its fill: dirty data is
              // kept with the tracker and installed as it is, otherwise the
              // line comes from the buffer or memory
              trk_update_valid = 1'b1;
              trk_update_entry.kind = TRK_FILL;
              trk_update_entry.need_snoop = 1'b0;
              if (sf_hit) begin
                sf_new.way[sf_way].lock = 1'b1;
              end
              if (op.snoop_dirty) begin
                trk_update_entry.data_arrived = 1'b1;
                trk_update_entry.from_payload = 1'b1;
                payload_save = 1'b1;
                payload_idx = trk_idx[MSHR_W-1:0];
              end else if (wbb_hit[0]) begin
                trk_update_entry.from_wbb = 1'b1;
                trk_update_entry.wbb_idx = wbb_idx[0];
                pin_valid = 1'b1;
              end else begin
                trk_update_entry.need_fill = 1'b1;
              end
            end else if (trk.kind == TRK_SNOOP && trk.op != OP_PRB_FLIP_DEV && op.snoop_dirty &&
                         sf_hit && sf_state == HOST_E && !hit) begin
              // Dirty data for a write's snoop of a host owner. The tracker
              // installs it as a modified line and the write, waiting on this
              // tracker, then hits. No buffer entry is needed, so a write-back
              // of the line in flight does not hold the write up.
              trk_update_valid = 1'b1;
              trk_update_entry.kind = TRK_FILL;
              trk_update_entry.need_snoop = 1'b0;
              trk_update_entry.data_arrived = 1'b1;
              trk_update_entry.from_payload = 1'b1;
              payload_save = 1'b1;
              payload_idx = trk_idx[MSHR_W-1:0];
              sf_new.way[sf_way].lock = 1'b1;
            end else begin
              trk_free_valid = 1'b1;
              probe_done_now = trk.op == OP_PRB_FLIP_DEV;
              if (op.snoop_dirty && trk.wbb_valid) begin
                action.wbb_write = 1'b1;
                action.wbb_idx   = trk.wbb_idx;
              end else if (trk.wbb_valid) begin
                release_valid = 1'b1;
              end else if (op.snoop_dirty) begin
                fault_valid = 1'b1;
                fault.kind  = FLT_HOST_UNEXPECTED;
              end
            end
          end else begin
            fault_valid = 1'b1;
            fault.kind  = FLT_HOST_UNEXPECTED;
          end
        end

        default: begin
          if (host_access && hit && !hit_bias_known) begin
            // With its bias unknown the line leaves the bank, a dirty one
            // through the buffer, and the request comes back as a miss
            wait_now = 1'b1;
            if (!tag_cur.way[hit_way].dirty) begin
              wait_ready = 1'b1;
              tag_new.way[hit_way] = '0;
            end else if (wbb_ok[0]) begin
              wait_ready = 1'b1;
              tag_new.way[hit_way] = '0;
              claim = claim_at(0, op.ctl.line, tag_cur.way[hit_way].tenant);
              action.data_read = 1'b1;
              action.way = hit_way;
              action.wbb_write = 1'b1;
              action.wbb_from_ram = 1'b1;
              action.wbb_idx = claim.idx;
            end

          end else if (host_access && hit_bias_dev) begin
            // Ask for a flip to host bias and park
            wait_now = 1'b1;
            wait_kind = WAIT_FLIP;
            release_reservation = 1'b1;
            flip_ask = !flip_req_busy;
            fault_valid = !op.bias_logged;
            fault.kind = FLT_HOST_BIAS;

          end else begin
            case (op.ctl.op)

              OP_DEV_RD: begin
                if (hit) begin
                  done = 1'b1;
                  tag_new.plru = plru_touch(tag_cur.plru, hit_way);
                  action.data_read = 1'b1;
                  action.way = hit_way;
                  action.rd_rsp = 1'b1;
                end else if (sf_hit && sf_state == HOST_E) begin
                  // Host owns it: BISnpData, and the tracker takes the read
                  if (quota_ok && tenant_free_any && snoop_room) begin
                    done = 1'b1;
                    new_trk.kind = TRK_SNOOP;
                    new_trk.snoop_op = DSNP_DATA;
                    new_trk.need_snoop = 1'b1;
                    trk_alloc_valid = 1'b1;
                    sf_new.way[sf_way].lock = 1'b1;
                  end else begin
                    wait_now  = 1'b1;
                    mshr_wait = !(quota_ok && tenant_free_any);
                  end
                end else if (quota_ok && tenant_free_any) begin
                  done = 1'b1;
                  new_trk.kind = TRK_FILL;
                  trk_alloc_valid = 1'b1;
                  if (sf_hit) begin
                    sf_new.way[sf_way].lock = 1'b1;
                  end
                end else begin
                  wait_now  = 1'b1;
                  mshr_wait = 1'b1;
                end
              end

              OP_DEV_WR, OP_H_WRLINE: begin
                if (sf_hit) begin
                  // Host copy first goes with BISnpInv
                  if (quota_ok && tenant_free_any && snoop_room) begin
                    new_trk.kind = TRK_SNOOP;
                    new_trk.snoop_op = DSNP_INV;
                    new_trk.need_snoop = 1'b1;
                    trk_alloc_valid = 1'b1;
                    sf_new.way[sf_way].lock = 1'b1;
                    wait_kind = WAIT_TRACKER;
                    wait_trk = tenant_free_idx;
                  end else begin
                    mshr_wait = !(quota_ok && tenant_free_any);
                  end
                  wait_now = 1'b1;
                end else if (hit) begin
                  // A full line is written in S4 without a read
                  done = 1'b1;
                  tag_new.way[hit_way].state = MESI_M;
                  tag_new.way[hit_way].dirty = 1'b1;
                  tag_new.plru = plru_touch(tag_cur.plru, hit_way);
                  action.data_read = !(&be);
                  action.data_write = 1'b1;
                  action.way = hit_way;
                  action.wr_rsp = op.ctl.op == OP_DEV_WR;
                  action.grant = op.ctl.op == OP_H_WRLINE;
                  action.grant_op = DRSP_CMP;
                end else if (&be && op.ctl.op == OP_DEV_WR) begin
                  // Full line: allocate without a fill. Its bias stays
                  // unknown.
                  if (!victim_dirty || wbb_ok[1]) begin
                    done = 1'b1;
                    tag_new.way[victim_way].tag = line_tag;
                    tag_new.way[victim_way].state = MESI_M;
                    tag_new.way[victim_way].dirty = 1'b1;
                    tag_new.way[victim_way].tenant = op.ctl.tenant;
                    tag_new.way[victim_way].bias_known = 1'b0;
                    tag_new.way[victim_way].bias_dev = 1'b0;
                    tag_new.plru = plru_touch(tag_cur.plru, victim_way);
                    action.way = victim_way;
                    action.data_write = 1'b1;
                    action.wr_rsp = 1'b1;
                    if (victim_dirty) begin
                      claim = claim_at(1, victim_line, tag_cur.way[victim_way].tenant);
                      action.data_read = 1'b1;
                      action.wbb_write = 1'b1;
                      action.wbb_from_ram = 1'b1;
                      action.wbb_idx = claim.idx;
                    end
                  end else begin
                    wait_now = 1'b1;
                  end
                end else if (quota_ok && tenant_free_any) begin
                  done = 1'b1;
                  new_trk.kind = TRK_FILL;
                  trk_alloc_valid = 1'b1;
                end else begin
                  wait_now  = 1'b1;
                  mshr_wait = 1'b1;
                end
              end

              OP_H_RDSHARED, OP_H_RDOWN: begin
                need_data = op.ctl.op == OP_H_RDOWN && hit && tag_cur.way[hit_way].dirty;
                if (!quota_ok || !tenant_free_any) begin
                  wait_now  = 1'b1;
                  mshr_wait = 1'b1;
                end else if (!sf_slot_ok) begin
                  // Filter set full: evict a victim with BISnpInv first. The
                  // freed way is kept for this request.
                  wait_now = 1'b1;
                  if (lookup.sf_victim_valid && special_free_any && snoop_room &&
                      (sf_victim_state != HOST_E || wbb_ok[2])) begin
                    trk_alloc_valid = 1'b1;
                    trk_alloc_idx = special_free_idx;
                    new_trk.kind = TRK_SF_EVICT;
                    new_trk.line = sf_victim_line;
                    new_trk.snoop_op = DSNP_INV;
                    new_trk.need_snoop = 1'b1;
                    new_trk.reserve_tag = line_tag;
                    sf_new.way[lookup.sf_victim_way].lock = 1'b1;
                    wait_kind = WAIT_TRACKER;
                    wait_trk = special_free_idx;
                    if (sf_victim_state == HOST_E) begin
                      claim = claim_at(2, sf_victim_line, sf_cur.way[lookup.sf_victim_way].tenant);
                      new_trk.wbb_valid = 1'b1;
                      new_trk.wbb_idx = claim.idx;
                    end
                  end
                end else if (need_data && !wbb_ok[0]) begin
                  wait_now = 1'b1;
                end else if (hit) begin
                  done = 1'b1;
                  new_trk.kind = TRK_GO_HOLD;
                  trk_alloc_valid = 1'b1;
                  sf_new.way[sf_slot].tag = line_tag;
                  sf_new.way[sf_slot].lock = 1'b1;
                  sf_new.way[sf_slot].tenant = op.ctl.tenant;
                  sf_new.plru = plru_touch(sf_cur.plru, sf_slot);
                  action.data_read = 1'b1;
                  action.way = hit_way;
                  action.grant = 1'b1;
                  if (op.ctl.op == OP_H_RDSHARED) begin
                    sf_new.way[sf_slot].state = HOST_S;
                    tag_new.way[hit_way].state = MESI_S;
                    action.grant_op = DRSP_GO_S;
                  end else begin
                    sf_new.way[sf_slot].state = HOST_E;
                    tag_new.way[hit_way] = '0;
                    action.grant_op = DRSP_GO_E;
                    if (need_data) begin
                      claim = claim_at(0, op.ctl.line, tag_cur.way[hit_way].tenant);
                      action.wbb_write = 1'b1;
                      action.wbb_from_ram = 1'b1;
                      action.wbb_idx = claim.idx;
                    end
                  end
                end else begin
                  // Miss: fill without allocating, the filter slot reserved now
                  done = 1'b1;
                  new_trk.kind = TRK_FILL;
                  trk_alloc_valid = 1'b1;
                  sf_new.way[sf_slot].tag = line_tag;
                  sf_new.way[sf_slot].lock = 1'b1;
                  sf_new.way[sf_slot].state = sf_hit ? sf_state : HOST_NONE;
                  sf_new.way[sf_slot].tenant = op.ctl.tenant;
                  sf_new.plru = plru_touch(sf_cur.plru, sf_slot);
                end
              end

              OP_H_DIRTYEVICT: begin
                if (sf_hit && sf_state == HOST_E) begin
                  if (wbb_ok[0]) begin
                    done = 1'b1;
                    sf_new.way[sf_way] = '0;
                    claim = claim_at(0, op.ctl.line, op.ctl.tenant);
                    action.wbb_write = 1'b1;
                    action.wbb_idx = claim.idx;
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
                if (hit && op.ctl.op == OP_PRB_FLUSH_LINE && tag_cur.way[hit_way].dirty) begin
                  if (wbb_ok[0]) begin
                    done = 1'b1;
                    tag_new.way[hit_way] = '0;
                    claim = claim_at(0, op.ctl.line, tag_cur.way[hit_way].tenant);
                    claim.probe = 1'b1;
                    action.data_read = 1'b1;
                    action.way = hit_way;
                    action.wbb_write = 1'b1;
                    action.wbb_from_ram = 1'b1;
                    action.wbb_idx = claim.idx;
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

              // A flip probe marks the bank copy with the new bias. To device
              // bias, a host copy is back-invalidated first by a tracker of
              // its own, and the probe is done when that snoop is.
              OP_PRB_FLIP_HOST, OP_PRB_FLIP_DEV: begin
                if (flip_dev && sf_hit && sf_state != HOST_NONE) begin
                  if (special_free_any && snoop_room && (sf_state != HOST_E || wbb_ok[0])) begin
                    done = 1'b1;
                    trk_alloc_valid = 1'b1;
                    trk_alloc_idx = special_free_idx;
                    new_trk.kind = TRK_SNOOP;
                    new_trk.tenant = sf_cur.way[sf_way].tenant;
                    new_trk.snoop_op = DSNP_INV;
                    new_trk.need_snoop = 1'b1;
                    sf_new.way[sf_way].lock = 1'b1;
                    if (sf_state == HOST_E) begin
                      claim = claim_at(0, op.ctl.line, sf_cur.way[sf_way].tenant);
                      new_trk.wbb_valid = 1'b1;
                      new_trk.wbb_idx = claim.idx;
                    end
                  end else begin
                    wait_now = 1'b1;
                  end
                end else begin
                  done = 1'b1;
                  probe_done_now = 1'b1;
                end
                if (done && hit) begin
                  tag_new.way[hit_way].bias_known = 1'b1;
                  tag_new.way[hit_way].bias_dev   = flip_dev;
                end
              end

              default: begin
                done = 1'b1;
              end
            endcase
          end
        end
      endcase
    end

    decision = {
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
    };
  end

endmodule
