// Hotness tracker: counts the lanes' memory accesses per page in four
// sub-tables of 8-bit counters and queues promotion candidates per tenant.
// Each lane's reports pass a merge buffer and a cross-lane combiner, then
// queue at the sub-table of their page. An epoch sweep halves every counter,
// and after reset the table is cleared one set per cycle before any report
// is taken.
module akm_hot
  import akm_pkg::*;
  import akm_hot_pkg::*;
(
    input logic clk,
    input logic rst_n,
    akm_cfg_if.unit cfg,
    akm_hot_report_if.tracker report[NUM_BANKS],
    akm_candidate_if.tracker cand,
    akm_tier_stat_if.hot stat
);

  localparam logic [HOT_SET_W-1:0] LAST_SET = HOT_SET_W'(HOT_SETS_PER_SUB - 1);
  localparam int unsigned DROP_COUNT_W = $clog2(HOT_SUBTABLES + 1);
  localparam int unsigned LOST_COUNT_W = $clog2(NUM_BANKS + HOT_SUBTABLES + 1);
  localparam logic [2:0] MAX_UNTRACKED = 3'd7;

  // Table clear after reset
  logic clearing;
  logic ready;
  logic [HOT_SET_W-1:0] clear_set;

  // Lane side
  logic [NUM_BANKS-1:0] report_valid;
  logic [NUM_BANKS-1:0][PAGE_W-1:0] report_page;
  logic [NUM_BANKS-1:0][TENANT_W-1:0] report_tenant;
  logic [NUM_BANKS-1:0] report_in_hbm;
  logic [NUM_BANKS-1:0] merged_valid;
  akm_hot_update_t [NUM_BANKS-1:0] merged;
  logic [NUM_BANKS-1:0] combined_valid;
  akm_hot_update_t [NUM_BANKS-1:0] combined;
  logic [NUM_BANKS-1:0] combined_taken;
  logic [NUM_BANKS-1:0] overflow;

  // Drops from the migration engine
  logic drop_valid;
  logic [PAGE_W-1:0] drop_page;
  logic [TENANT_W-1:0] drop_tenant;

  // Epoch and sweep
  logic [EPOCH_W-1:0] epoch_count;
  logic [EPOCH_W-1:0] epoch_next;
  logic epoch;
  logic [HOT_PHASE_W-1:0] phase;
  logic sweep_active;
  logic sweep_queued;
  logic [HOT_SET_W-1:0] sweep_set;
  logic sweep_slot;
  logic sweep_last;

  // Sub-table signals
  logic [HOT_SUBTABLES-1:0][NUM_BANKS-1:0] sub_lane_valid;
  logic [HOT_SUBTABLES-1:0][NUM_BANKS-1:0] sub_lane_ready;
  logic [HOT_SUBTABLES-1:0] sub_drop_valid;
  logic [HOT_SUBTABLES-1:0] sub_drop_ready;
  logic [HOT_SUBTABLES-1:0] alloc_request;
  logic [HOT_SUBTABLES-1:0][TENANT_W-1:0] alloc_tenant;
  logic [HOT_SUBTABLES-1:0] alloc_grant;
  logic [HOT_SUBTABLES-1:0] cand_request;
  logic [HOT_SUBTABLES-1:0][TENANT_W-1:0] cand_tenant;
  logic [HOT_SUBTABLES-1:0] cand_accept;
  logic [HOT_SUBTABLES-1:0] event_alloc;
  logic [HOT_SUBTABLES-1:0][TENANT_W-1:0] event_alloc_tenant;
  logic [HOT_SUBTABLES-1:0][HOT_WAYS-1:0] event_free;
  logic [HOT_SUBTABLES-1:0][HOT_WAYS-1:0][TENANT_W-1:0] event_free_tenant;
  logic [HOT_SUBTABLES-1:0] event_push;
  logic [HOT_SUBTABLES-1:0][TENANT_W-1:0] event_push_tenant;
  logic [HOT_SUBTABLES-1:0][PAGE_W-1:0] event_push_page;
  logic [HOT_SUBTABLES-1:0] event_dropped;
  logic [HOT_SUBTABLES-1:0] event_untracked;

  logic [NUM_TENANTS-1:0][HOT_QUOTA_W-1:0] quota;
  logic [NUM_TENANTS-1:0][HOT_COUNT_W-1:0] threshold;
  logic [NUM_TENANTS-1:0][HOT_QUOTA_W-1:0] entries;
  logic [NUM_TENANTS-1:0] over_quota;
  logic [NUM_TENANTS-1:0][$clog2(CANDIDATES_PER_TENANT):0] cand_depth;

  // Control counters
  logic [LOST_COUNT_W-1:0] lost;
  logic [HOT_PENDING_W-1:0] untracked_pending;
  logic [HOT_PENDING_W:0] untracked_total;
  logic [2:0] untracked_out;
  logic [DROP_COUNT_W-1:0] dropped;

  // Clear one set per cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b1;
      ready <= 1'b0;
      clear_set <= '0;
    end else if (clearing) begin
      clear_set <= clear_set + 1'b1;
      if (clear_set == LAST_SET) begin
        clearing <= 1'b0;
        ready <= 1'b1;
      end
    end
  end

  assign stat.hot_ready = ready;

  // Merge buffers
  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_lane
    assign report_valid[lane]  = report[lane].valid;
    assign report_page[lane]   = report[lane].page;
    assign report_tenant[lane] = report[lane].tenant;
    assign report_in_hbm[lane] = report[lane].in_hbm;

    akm_hot_merge u_merge (
        .clk(clk),
        .rst_n(rst_n),
        .accept(ready),
        .report_valid(report_valid[lane]),
        .report_page(report_page[lane]),
        .report_tenant(report_tenant[lane]),
        .report_in_hbm(report_in_hbm[lane]),
        .out_valid(merged_valid[lane]),
        .out(merged[lane])
    );
  end

  akm_hot_combine u_combine (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(merged_valid),
      .in(merged),
      .out_valid(combined_valid),
      .out(combined)
  );

  // Sub-table queues, where an update that finds its queue full is lost
  always_comb begin
    for (int sub = 0; sub < HOT_SUBTABLES; sub++) begin
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        sub_lane_valid[sub][lane] = combined_valid[lane] &&
            (hot_sub_of(combined[lane].page) == HOT_SUB_W'(sub));
      end
    end
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      combined_taken[lane] = sub_lane_ready[hot_sub_of(combined[lane].page)][lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow <= '0;
    end else begin
      overflow <= combined_valid & ~combined_taken;
    end
  end

  // Drop channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid <= 1'b0;
    end else begin
      drop_valid <= ready && cand.drop_valid;
    end
  end

  always_ff @(posedge clk) begin
    drop_page   <= cand.drop_page;
    drop_tenant <= cand.drop_tenant;
  end

  always_comb begin
    for (int sub = 0; sub < HOT_SUBTABLES; sub++) begin
      sub_drop_valid[sub] = drop_valid && (hot_sub_of(drop_page) == HOT_SUB_W'(sub));
    end
  end

  // Epoch timer
  assign epoch_next = epoch_count + 1'b1;
  assign epoch = ready && (cfg.cfg.epoch_cycles != '0) && (epoch_next >= cfg.cfg.epoch_cycles);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_count <= '0;
    end else if (!ready || epoch || (cfg.cfg.epoch_cycles == '0)) begin
      epoch_count <= '0;
    end else begin
      epoch_count <= epoch_next;
    end
  end

  // Sweep: one set of every sub-table in each HOT_SWEEP_PERIOD cycles. An
  // epoch that comes while a sweep runs starts the next one right after it.
  assign sweep_slot = sweep_active && (phase == '0);
  assign sweep_last = sweep_slot && (sweep_set == LAST_SET);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
      sweep_active <= 1'b0;
      sweep_queued <= 1'b0;
      sweep_set <= '0;
    end else begin
      phase <= phase + 1'b1;
      if (sweep_slot) begin
        sweep_set <= sweep_last ? '0 : sweep_set + 1'b1;
      end
      if (sweep_last) begin
        sweep_active <= sweep_queued || epoch;
        sweep_queued <= 1'b0;
      end else if (epoch) begin
        sweep_active <= 1'b1;
        sweep_queued <= sweep_active;
      end
    end
  end

  // Quota and threshold copies
  // The per-tenant limits are registered here because they fan out to every
  // sub-table's update stage and change only on a register write.
  always_ff @(posedge clk) begin
    quota <= cfg.cfg.hot_quota;
    threshold <= cfg.cfg.hot_threshold;
  end

  // Sub-tables
  for (genvar sub = 0; sub < HOT_SUBTABLES; sub++) begin : g_sub
    akm_hot_sub #(
        .SUB_ID(HOT_SUB_W'(sub))
    ) u_sub (
        .clk(clk),
        .rst_n(rst_n),
        .clear_valid(clearing),
        .clear_set(clear_set),
        .lane_valid(sub_lane_valid[sub]),
        .lane_update(combined),
        .lane_ready(sub_lane_ready[sub]),
        .drop_valid(sub_drop_valid[sub]),
        .drop_page(drop_page),
        .drop_tenant(drop_tenant),
        .drop_ready(sub_drop_ready[sub]),
        .sweep_valid(sweep_slot),
        .sweep_set(sweep_set),
        .over_quota(over_quota),
        .threshold(threshold),
        .alloc_request(alloc_request[sub]),
        .alloc_tenant(alloc_tenant[sub]),
        .alloc_grant(alloc_grant[sub]),
        .cand_request(cand_request[sub]),
        .cand_tenant(cand_tenant[sub]),
        .cand_accept(cand_accept[sub]),
        .event_alloc(event_alloc[sub]),
        .event_alloc_tenant(event_alloc_tenant[sub]),
        .event_free(event_free[sub]),
        .event_free_tenant(event_free_tenant[sub]),
        .event_push(event_push[sub]),
        .event_push_tenant(event_push_tenant[sub]),
        .event_push_page(event_push_page[sub]),
        .event_dropped(event_dropped[sub]),
        .event_untracked(event_untracked[sub])
    );
  end

  akm_hot_quota u_quota (
      .clk(clk),
      .rst_n(rst_n),
      .quota(quota),
      .alloc_request(alloc_request),
      .alloc_tenant(alloc_tenant),
      .alloc_grant(alloc_grant),
      .event_alloc(event_alloc),
      .event_alloc_tenant(event_alloc_tenant),
      .event_free(event_free),
      .event_free_tenant(event_free_tenant),
      .entries(entries),
      .over_quota(over_quota)
  );

  akm_hot_cand u_cand (
      .clk(clk),
      .rst_n(rst_n),
      .request(cand_request),
      .request_tenant(cand_tenant),
      .accept(cand_accept),
      .push(event_push),
      .push_tenant(event_push_tenant),
      .push_page(event_push_page),
      .pop_valid(cand.pop_valid),
      .pop_tenant(cand.pop_tenant),
      .head_valid(cand.head_valid),
      .head_page(cand.head_page),
      .depth(cand_depth)
  );

  // UNTRACKED events: up to eight in a cycle, passed on at up to seven
  always_comb begin
    lost = '0;
    dropped = '0;
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      lost = lost + LOST_COUNT_W'(overflow[lane]);
    end
    for (int sub = 0; sub < HOT_SUBTABLES; sub++) begin
      lost = lost + LOST_COUNT_W'(event_untracked[sub]);
      dropped = dropped + DROP_COUNT_W'(event_dropped[sub]);
    end
  end

  assign untracked_total = (HOT_PENDING_W + 1)'(untracked_pending) + (HOT_PENDING_W + 1)'(lost);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      untracked_pending <= '0;
      untracked_out <= '0;
      stat.hot_dropped <= '0;
    end else begin
      if (untracked_total > (HOT_PENDING_W + 1)'(MAX_UNTRACKED)) begin
        untracked_out <= MAX_UNTRACKED;
        untracked_pending <= HOT_PENDING_W'(untracked_total - (HOT_PENDING_W + 1)'(MAX_UNTRACKED));
      end else begin
        untracked_out <= 3'(untracked_total);
        untracked_pending <= '0;
      end

      stat.hot_dropped <= 3'(dropped);
    end
  end

  assign stat.untracked = untracked_out;

endmodule
