// Invariants of the bank pipeline, bound into every akm_bank_pipe
module akm_bank_pipe_chk
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] mshr_min,
    input logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] mshr_max,
    input logic [NUM_TENANTS-1:0][   BANK_WAYS-1:0] way_mask,

    input logic                           tag_write,
    input akm_tag_entry_t [BANK_WAYS-1:0] tag_base,
    input akm_tag_entry_t [BANK_WAYS-1:0] tag_new,
    input akm_sf_entry_t  [  SF_WAYS-1:0] sf_new,

    input logic                                                trk_alloc_valid,
    input logic           [   TRACKER_W-1:0]                   trk_alloc_idx,
    input logic           [ LINE_ADDR_W-1:0]                   trk_alloc_line,
    input logic           [    TENANT_W-1:0]                   trk_alloc_tenant,
    input logic           [    TRACKERS-1:0]                   trk_valid,
    input akm_trk_entry_t                                      trk_entry       [TRACKERS],
    input logic           [ NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] tenant_count,
    input logic           [MSHR_COUNT_W-1:0]                   trk_free_count,
    input logic                                                tenant_free_any,
    input logic                                                quota_ok,

    input logic                   s3_request,
    input akm_op_e                s3_op,
    input logic    [TENANT_W-1:0] s3_tenant,

    input logic rq_insert_valid,
    input logic rq_free_any,
    input logic claim_valid,
    input logic claim_new,
    input logic wbb_free_any,

    input logic           after_same_set,
    input akm_pipe_kind_e s3_kind,

    input logic                 s2_fill,
    input logic [TRACKER_W-1:0] s2_trk,
    input logic                 s2_wbb_read,
    input logic [    WBB_W-1:0] s2_wbb_idx,

    // Page bias and parking
    input logic                            sf_grant,
    input logic                            grant_from_fill,
    input logic                            grant_trk_bias_valid,
    input logic                            grant_trk_bias_dev,
    input logic                            grant_hit_bias_known,
    input logic                            grant_hit_bias_dev,
    input logic                            park_replay,
    input logic                            park_fill,
    input logic            [TRACKER_W-1:0] park_fill_trk,
    input logic                            trk_free_valid,
    input logic            [TRACKER_W-1:0] trk_free_idx,
    input logic                            park_sf_hit,
    input logic                            park_sf_lock,
    input akm_op_e                         park_op,
    input akm_host_state_e                 park_sf_state,
    input logic                            park_from_wbb,
    input logic                            unpin_valid,
    input logic                            pin_valid,
    input logic                            claim_any,

    // Host park array and what its requests hold
    input logic         [PARK_ENTRIES-1:0] park_valid,
    input akm_req_ctl_t                    park_ctl        [PARK_ENTRIES],
    input logic                            park_release,
    input logic         [      PARK_W-1:0] park_release_idx,
    input logic                            rq_insert,
    input akm_op_e                         rq_insert_op,
    input logic         [ LINE_ADDR_W-1:0] rq_insert_line
);

  logic [BANK_WAYS-1:0] bank_exclusive_listed;
  logic [SF_WAYS-1:0] host_exclusive_valid;
  logic alloc_line_busy;
  logic [MSHR_COUNT_W+TENANT_W-1:0] unused_reservation;
  logic alloc_tenant_pool;
  logic [TENANT_W-1:0] alloc_tenant;
  logic [NUM_TENANTS-1:0][BANK_WAYS-1:0] lookup_mask;
  logic [BANK_WAYS-1:0] install_outside;
  logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] trackers_held;
  logic [MSHR_COUNT_W+TENANT_W-1:0] reserved_total;
  logic below_minimum;

  // Written sets against the filter written with them
  always_comb begin
    for (int w = 0; w < BANK_WAYS; w++) begin
      bank_exclusive_listed[w] = 1'b0;
      for (int v = 0; v < SF_WAYS; v++) begin
        if ((tag_new[w].state == MESI_E || tag_new[w].state == MESI_M) &&
            sf_new[v].state != HOST_NONE && sf_new[v].tag == tag_new[w].tag) begin
          bank_exclusive_listed[w] = 1'b1;
        end
      end
    end
    for (int v = 0; v < SF_WAYS; v++) begin
      host_exclusive_valid[v] = 1'b0;
      for (int w = 0; w < BANK_WAYS; w++) begin
        if (sf_new[v].state == HOST_E && tag_new[w].state != MESI_I &&
            sf_new[v].tag == tag_new[w].tag) begin
          host_exclusive_valid[v] = 1'b1;
        end
      end
    end
  end

  bank_exclusive_not_at_host :
  assert property (@(posedge clk) disable iff (!rst_n) tag_write |-> bank_exclusive_listed == '0)
  else $error("%m: line E/M in the bank while the snoop filter lists the host");

  host_exclusive_not_in_bank :
  assert property (@(posedge clk) disable iff (!rst_n) tag_write |-> host_exclusive_valid == '0)
  else $error("%m: line exclusive at the host while valid in the bank");

  // One tracker per line
  always_comb begin
    alloc_line_busy = 1'b0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (trk_valid[i] && trk_entry[i].line == trk_alloc_line) begin
        alloc_line_busy = 1'b1;
      end
    end
  end

  one_tracker_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) trk_alloc_valid |-> !alloc_line_busy)
  else $error("%m: second tracker for line %h", trk_alloc_line);

  tracker_free_on_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) trk_alloc_valid |-> !trk_valid[trk_alloc_idx])
  else $error("%m: tracker %0d allocated while busy", trk_alloc_idx);

  // Tenant limits, recomputed exactly
  assign alloc_tenant_pool = trk_alloc_valid && trk_alloc_idx < TRACKER_W'(MSHRS);
  assign alloc_tenant = trk_alloc_tenant;

  always_comb begin
    unused_reservation = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (mshr_min[t] > tenant_count[t]) begin
        unused_reservation = unused_reservation +
            (MSHR_COUNT_W + TENANT_W)'(mshr_min[t] - tenant_count[t]);
      end
    end
  end

  tenant_below_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_tenant_pool |-> tenant_count[alloc_tenant] < mshr_max[alloc_tenant])
  else $error("%m: tenant %0d took an MSHR at its limit", alloc_tenant);

  tenant_reservation_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_tenant_pool && tenant_count[alloc_tenant] >= mshr_min[alloc_tenant] |->
      (MSHR_COUNT_W + TENANT_W)'(trk_free_count) > unused_reservation)
  else $error("%m: tenant %0d took a reserved MSHR", alloc_tenant);

  // The victim was chosen in S2 with the masks of that cycle. A mask of 0
  // allows every way.
  always_ff @(posedge clk) begin
    lookup_mask <= way_mask;
  end

  always_comb begin
    for (int w = 0; w < BANK_WAYS; w++) begin
      logic [BANK_WAYS-1:0] allowed;
      logic installed;
      allowed = lookup_mask[tag_new[w].tenant];
      if (allowed == '0) begin
        allowed = '1;
      end
      installed = tag_new[w].state != MESI_I &&
          (tag_base[w].state == MESI_I || tag_base[w].tag != tag_new[w].tag);
      install_outside[w] = installed && !allowed[w];
    end
  end

  allocation_inside_way_mask :
  assert property (@(posedge clk) disable iff (!rst_n) tag_write |-> install_outside == '0)
  else $error("%m: line installed outside its tenant's way mask (ways %h)", install_outside);

  // Tenant counts against the trackers they stand for
  always_comb begin
    trackers_held = '0;
    for (int i = 0; i < MSHRS; i++) begin
      if (trk_valid[i]) begin
        trackers_held[trk_entry[i].tenant] = trackers_held[trk_entry[i].tenant] + 1'b1;
      end
    end
  end

  tenant_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) tenant_count == trackers_held)
  else $error("%m: per-tenant MSHR counts disagree with the trackers held");

  // A tenant below its minimum and its limit can always take an MSHR, as long
  // as software keeps the minimums within the MSHRs
  always_comb begin
    reserved_total = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      reserved_total = reserved_total + (MSHR_COUNT_W + TENANT_W)'(mshr_min[t]);
    end
    below_minimum = tenant_count[s3_tenant] < mshr_min[s3_tenant] &&
        tenant_count[s3_tenant] < mshr_max[s3_tenant];
  end

  minimum_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) s3_request && !is_probe_op(
      s3_op
  ) && below_minimum &&
      reserved_total <= (MSHR_COUNT_W + TENANT_W)'(MSHRS) |-> quota_ok && tenant_free_any)
  else $error("%m: tenant %0d refused an MSHR below its minimum", s3_tenant);

  // Space was there
  replay_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) rq_insert_valid |-> rq_free_any)
  else $error("%m: replay insert with the queue full");

  wbb_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim_valid && claim_new |-> wbb_free_any)
  else $error("%m: write-back buffer claim with no free entry");

  // A grant that lists the host in the snoop filter needs a known host bias
  host_listed_only_on_host_bias :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_grant |-> (grant_from_fill ? grant_trk_bias_valid && !grant_trk_bias_dev :
                    grant_hit_bias_known && !grant_hit_bias_dev))
  else $error("%m: snoop-filter entry for a request whose page is not known host-biased");

  // Parked ops hold nothing on their line
  logic park_keeps_reservation;

  assign park_keeps_reservation = is_host_access_op(
      park_op
  ) && park_sf_hit && park_sf_lock && park_sf_state == HOST_NONE;

  replay_park_holds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_replay |-> !trk_alloc_valid && !claim_any && !pin_valid && !park_keeps_reservation)
  else $error("%m: parked op took a tracker or buffer entry");

  // A host request whose fill found its page device-biased frees that tracker
  // as it moves to the park array
  fill_park_frees_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_fill |-> trk_free_valid && trk_free_idx == park_fill_trk &&
      !(park_sf_hit && park_sf_lock) && unpin_valid == park_from_wbb && !pin_valid && !claim_any &&
      !trk_alloc_valid)
  else $error("%m: host request parked from its fill kept its tracker, filter lock or pin");

  // No parked host request holds a tracker, or gets a replay entry while it
  // stays parked. Filter evictions carry the evicting request's op for
  // another line, so they are left out.
  logic [PARK_ENTRIES-1:0] park_with_tracker;
  logic [PARK_ENTRIES-1:0] park_with_replay;

  always_comb begin
    for (int p = 0; p < PARK_ENTRIES; p++) begin
      park_with_tracker[p] = 1'b0;
      for (int i = 0; i < TRACKERS; i++) begin
        if (park_valid[p] && trk_valid[i] && trk_entry[i].kind != TRK_SF_EVICT && is_host_access_op(
                trk_entry[i].op
            ) && trk_entry[i].line == park_ctl[p].line) begin
          park_with_tracker[p] = 1'b1;
        end
      end
      park_with_replay[p] = park_valid[p] && rq_insert && is_host_access_op(rq_insert_op) &&
          park_ctl[p].line == rq_insert_line && !(park_release && park_release_idx == PARK_W'(p));
    end
  end

  parked_host_holds_no_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) park_with_tracker == '0)
  else $error("%m: parked host request also holds a tracker (entries %h)", park_with_tracker);

  parked_host_holds_no_replay :
  assert property (@(posedge clk) disable iff (!rst_n) park_with_replay == '0)
  else $error("%m: parked host request also took a replay entry (entries %h)", park_with_replay);

  // Only a GoAck may follow an op of its own set directly
  same_set_only_goack :
  assert property (@(posedge clk) disable iff (!rst_n) after_same_set |-> s3_kind == PIPE_GOACK)
  else $error("%m: op decided right behind another op of its set");

  // The buffer read looked up in S1 still matches the fill's tracker in S2
  fill_buffer_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_wbb_read == (s2_fill && trk_entry[s2_trk].from_wbb) &&
      (!s2_wbb_read || s2_wbb_idx == trk_entry[s2_trk].wbb_idx))
  else $error("%m: fill's buffer entry changed between S1 and S2");

endmodule

bind akm_bank_pipe akm_bank_pipe_chk u_akm_bank_pipe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mshr_min(mshr_min),
    .mshr_max(mshr_max),
    .way_mask(way_mask),
    .tag_write(s3.valid),
    .tag_base(s3_tag_base.way),
    .tag_new(decision.tag_new.way),
    .sf_new(decision.sf_new.way),
    .trk_alloc_valid(decision.trk_alloc_valid),
    .trk_alloc_idx(decision.trk_alloc_idx),
    .trk_alloc_line(decision.trk_alloc_entry.line),
    .trk_alloc_tenant(decision.trk_alloc_entry.tenant),
    .trk_valid(trk_valid),
    .trk_entry(trk_entry),
    .tenant_count(tenant_count),
    .trk_free_count(trk_free_count),
    .tenant_free_any(tenant_free_any),
    .quota_ok(quota_ok),
    .s3_request(s3.valid && s3.kind == PIPE_REQUEST && !s3.fill),
    .s3_op(s3.ctl.op),
    .s3_tenant(s3.ctl.tenant),
    .rq_insert_valid(rq_insert_valid),
    .rq_free_any(rq_free_any),
    .claim_valid(decision.claim.valid),
    .claim_new(decision.claim.allocate),
    .wbb_free_any(wbb_free_any),
    .after_same_set(s3_after_same_set),
    .s3_kind(s3.kind),
    .s2_fill(s2.valid && s2.fill),
    .s2_trk(s2.trk),
    .s2_wbb_read(s2_wbb_read),
    .s2_wbb_idx(s2_wbb_idx),
    .sf_grant(s3.valid && decision.action.grant &&
              (decision.action.grant_op == DRSP_GO_S || decision.action.grant_op == DRSP_GO_E)),
    .grant_from_fill(decision.action.rsp_from_fill),
    .grant_trk_bias_valid(trk_entry[s3.trk].bias_valid),
    .grant_trk_bias_dev(trk_entry[s3.trk].bias_dev),
    .grant_hit_bias_known(s3_tag_base.way[s3_lookup.hit_way].bias_known),
    .grant_hit_bias_dev(s3_tag_base.way[s3_lookup.hit_way].bias_dev),
    .park_replay(s3.valid && decision.wait_now && decision.wait_kind == WAIT_FLIP),
    .park_fill(host_park && s3.fill),
    .park_fill_trk(s3.trk),
    .trk_free_valid(decision.trk_free_valid),
    .trk_free_idx(decision.trk_free_idx),
    .park_sf_hit(s3_lookup.sf_hit),
    .park_sf_lock(decision.sf_new.way[s3_lookup.sf_way].lock),
    .park_op(s3.ctl.op),
    .park_sf_state(decision.sf_new.way[s3_lookup.sf_way].state),
    .park_from_wbb(trk_entry[s3.trk].from_wbb),
    .unpin_valid(decision.unpin_valid),
    .pin_valid(decision.pin_valid),
    .claim_any(decision.claim.valid),
    .park_valid(park_valid),
    .park_ctl(u_park.ctl),
    .park_release(park_release_valid),
    .park_release_idx(s3.park_idx),
    .rq_insert(rq_insert_valid),
    .rq_insert_op(s3.ctl.op),
    .rq_insert_line(s3.ctl.line)
);
