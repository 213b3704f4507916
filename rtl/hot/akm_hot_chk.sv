// Checker bound to the hotness tracker
module akm_hot_chk
  import akm_pkg::*;
  import akm_hot_pkg::*;
(
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic                                                           ready,
    input logic                                                           clearing,
    input logic [         NUM_BANKS-1:0]                                  merged_valid,
    input logic [         NUM_BANKS-1:0]                                  combined_valid,
    input logic [     HOT_SUBTABLES-1:0]                                  sub_drop_valid,
    input logic [     HOT_SUBTABLES-1:0]                                  sub_drop_ready,
    input logic [       NUM_TENANTS-1:0][                HOT_QUOTA_W-1:0] entries,
    input logic [       NUM_TENANTS-1:0][                HOT_QUOTA_W-1:0] quota,
    input logic [       NUM_TENANTS-1:0][$clog2(CANDIDATES_PER_TENANT):0] cand_depth,
    input logic [       NUM_TENANTS-1:0]                                  head_valid,
    input logic                                                           pop_valid,
    input logic [          TENANT_W-1:0]                                  pop_tenant,
    input logic                                                           sweep_active,
    input logic                                                           sweep_queued,
    input logic [     HOT_PENDING_W-1:0]                                  untracked_pending
);

  localparam int unsigned TOTAL_W = $clog2(CANDIDATE_DEPTH + 1) + 1;

  logic [NUM_TENANTS-1:0][HOT_QUOTA_W-1:0] entries_before;
  logic counts_known;
  logic [TOTAL_W-1:0] cand_total;

  always_ff @(posedge clk) begin
    entries_before <= entries;
    counts_known   <= rst_n;
  end

  always_comb begin
    cand_total = '0;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      cand_total = cand_total + TOTAL_W'(cand_depth[tenant]);
    end
  end

  // No report is taken while the table clears
  nothing_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) clearing |->
      (merged_valid == '0) && (combined_valid == '0))
  else $error("%m: update in flight while the table clears");

  ready_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ready == !clearing)
  else $error("%m: hot_ready disagrees with the clear");

  // Drops from the migration engine always find room
  drop_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) (sub_drop_valid & ~sub_drop_ready) == '0)
  else $error("%m: a candidate drop found its queue full");

  // Entry quotas: a count only grows while it stays within the quota. A quota
  // lowered by software below the count is allowed, and the count then only
  // shrinks.
  for (genvar tenant = 0; tenant < NUM_TENANTS; tenant++) begin : g_tenant
    quota_kept :
    assert property (@(posedge clk) disable iff (!rst_n) counts_known
        && (entries[tenant] > entries_before[tenant]) |-> (entries[tenant] <= quota[tenant]))
    else
      $error("%m: tenant %0d holds %0d entries, quota %0d", tenant, entries[tenant], quota[tenant]);

    share_depth :
    assert property (@(posedge clk) disable iff (!rst_n) cand_depth[tenant] <= ($clog2(
        CANDIDATES_PER_TENANT
    ) + 1)'(CANDIDATES_PER_TENANT))
    else $error("%m: tenant %0d has %0d candidates", tenant, cand_depth[tenant]);
  end

  queue_total :
  assert property (@(posedge clk) disable iff (!rst_n) cand_total <= TOTAL_W'(CANDIDATE_DEPTH))
  else $error("%m: %0d candidates queued", cand_total);

  // The migration engine pops only a head it sees
  pop_of_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> head_valid[pop_tenant])
  else $error("%m: pop of tenant %0d with no candidate", pop_tenant);

  queued_only_while_active :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_queued |-> sweep_active)
  else $error("%m: sweep queued with none running");

  // At most eight UNTRACKED events come in a cycle and seven go out, and the
  // queues hold every update that has not gone either way, so the backlog
  // stays far below its limit.
  untracked_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) untracked_pending < HOT_PENDING_W'(64))
  else $error("%m: UNTRACKED backlog %0d", untracked_pending);

  cover_sweep_queued :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_queued);

  cover_tenant_share_full :
  cover property (@(posedge clk) disable iff (!rst_n) cand_depth[0] == 3'd4);

  cover_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) cand_total == TOTAL_W'(CANDIDATE_DEPTH));

endmodule

bind akm_hot akm_hot_chk u_akm_hot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .clearing(clearing),
    .merged_valid(merged_valid),
    .combined_valid(combined_valid),
    .sub_drop_valid(sub_drop_valid),
    .sub_drop_ready(sub_drop_ready),
    .entries(entries),
    .quota(cfg.cfg.hot_quota),
    .cand_depth(cand_depth),
    .head_valid(cand.head_valid),
    .pop_valid(cand.pop_valid),
    .pop_tenant(cand.pop_tenant),
    .sweep_active(sweep_active),
    .sweep_queued(sweep_queued),
    .untracked_pending(untracked_pending)
);
