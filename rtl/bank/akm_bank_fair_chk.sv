// Checker bound to every akm_bank_fair: counts, holds and sleeping entries
module akm_bank_fair_chk
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [REPLAY_ENTRIES-1:0]                     marked,
    input logic [REPLAY_ENTRIES-1:0]                     charged,
    input logic [      TENANT_W-1:0]                     entry_tenant [REPLAY_ENTRIES],
    input logic [      TENANT_W-1:0]                     charge_tenant[REPLAY_ENTRIES],
    input logic [   NUM_TENANTS-1:0][REPLAY_COUNT_W-1:0] waiting,
    input logic [REPLAY_COUNT_W-1:0]                     waiting_total,
    input logic [   NUM_TENANTS-1:0]                     hold,
    input logic [REPLAY_ENTRIES-1:0]                     sleep,
    input logic                                          pick_fire,
    input logic [      REPLAY_W-1:0]                     pick_idx
);

  logic [NUM_TENANTS-1:0][REPLAY_COUNT_W-1:0] recount;
  logic [REPLAY_COUNT_W-1:0] recount_total;

  always_comb begin
    recount = '0;
    recount_total = '0;
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      if (marked[i]) begin
        recount[entry_tenant[i]] = recount[entry_tenant[i]] + 1'b1;
        recount_total = recount_total + 1'b1;
      end
      if (charged[i]) begin
        recount[charge_tenant[i]] = recount[charge_tenant[i]] + 1'b1;
        recount_total = recount_total + 1'b1;
      end
    end
  end

  // Counts against the marks and charges
  waiting_matches_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting == recount && waiting_total == recount_total)
  else $error("%m: waiting counts disagree with the marked and charged replay entries");

  marked_or_charged :
  assert property (@(posedge clk) disable iff (!rst_n) (marked & charged) == '0)
  else $error("%m: a replay entry both marked and charged");

  // Only a tenant with waiting entries is held
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_hold
    hold_has_waiters :
    assert property (@(posedge clk) disable iff (!rst_n) hold[t] |-> $past(waiting[t]) != '0)
    else $error("%m: tenant %0d held with no entry waiting for an MSHR", t);
  end

  // Only marked entries sleep, and a sleeping entry is never picked
  sleep_only_marked :
  assert property (@(posedge clk) disable iff (!rst_n) (sleep & ~marked) == '0)
  else $error("%m: an unmarked replay entry sleeps");

  no_pick_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> !sleep[pick_idx])
  else $error("%m: replay entry %0d picked while asleep", pick_idx);

endmodule

bind akm_bank_fair akm_bank_fair_chk u_akm_bank_fair_chk (
    .clk(clk),
    .rst_n(rst_n),
    .marked(marked),
    .charged(charged),
    .entry_tenant(entry_tenant),
    .charge_tenant(charge_tenant),
    .waiting(waiting),
    .waiting_total(waiting_total),
    .hold(hold),
    .sleep(sleep),
    .pick_fire(pick_valid && pick_take),
    .pick_idx(pick_idx)
);
