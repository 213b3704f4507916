// Tenant fairness of one bank's replay queue. We mark every replay entry that
// waits because its tenant cannot take an MSHR, and charge every entry chained
// behind a marked or charged one on its line to the marked entry's tenant. We
// count marks and charges per tenant and raise the tenant's hold to the
// crossbar when it has more than its share, so the replay queue keeps room for
// every other tenant. A marked entry also sleeps until its tenant could take
// an MSHR, so a freed tracker does not wake a whole tenant's worth of replays
// that would only wait again.
module akm_bank_fair
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] mshr_min,
    input logic [ NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] mshr_max,
    input logic [ NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] tenant_count,
    input logic [MSHR_COUNT_W-1:0]                   free_count,

    // S3 decision of a request op
    input logic                     decide_valid,
    input logic                     decide_replay,
    input logic      [TENANT_W-1:0] decide_tenant,
    input logic      [REPLAY_W-1:0] decide_idx,
    input logic                     insert_valid,
    input logic      [REPLAY_W-1:0] insert_idx,
    input logic                     insert_prev_valid,
    input logic      [REPLAY_W-1:0] insert_prev_idx,
    input logic                     requeue_valid,
    input logic                     release_valid,
    input akm_wait_e                wait_kind,
    input logic                     wait_ready,
    input logic                     mshr_wait,

    // S0 pick
    input logic                pick_valid,
    input logic                pick_take,
    input logic [REPLAY_W-1:0] pick_idx,

    output logic [REPLAY_ENTRIES-1:0] sleep,
    output logic [   NUM_TENANTS-1:0] hold
);

  // A quarter of the non-probe entries per tenant, half of them for all
  // tenants together
  localparam int unsigned SHARED_ENTRIES = REPLAY_ENTRIES - REPLAY_PROBE_RESERVE;
  localparam int unsigned HOLD_SHARE = SHARED_ENTRIES / 4;
  localparam int unsigned HOLD_TOTAL = SHARED_ENTRIES / 2;
  localparam int unsigned RESERVED_W = MSHR_COUNT_W + TENANT_W;

  logic [REPLAY_ENTRIES-1:0] marked;
  logic [REPLAY_ENTRIES-1:0] charged;
  logic [TENANT_W-1:0] entry_tenant[REPLAY_ENTRIES];
  logic [TENANT_W-1:0] charge_tenant[REPLAY_ENTRIES];
  logic [NUM_TENANTS-1:0][REPLAY_COUNT_W-1:0] waiting;
  logic [REPLAY_COUNT_W-1:0] waiting_total;

  logic mark_write;
  logic [REPLAY_W-1:0] mark_idx;
  logic mark_new;
  logic mark_old;
  logic charge_new;
  logic charge_old;
  logic [TENANT_W-1:0] new_tenant;
  logic [TENANT_W-1:0] old_tenant;
  logic count_new;
  logic count_old;
  logic count_keep;
  logic [NUM_TENANTS-1:0][REPLAY_COUNT_W-1:0] waiting_plus;
  logic [NUM_TENANTS-1:0][REPLAY_COUNT_W-1:0] waiting_minus;
  logic [NUM_TENANTS-1:0] waiting_up;
  logic [NUM_TENANTS-1:0] waiting_down;

  logic [RESERVED_W-1:0] reserved;
  logic [NUM_TENANTS-1:0] can_take;
  logic [NUM_TENANTS-1:0] replay_out;
  logic replay_done;
  logic [1:0] done_delay;
  logic [TENANT_W-1:0] done_tenant[2];

  // Marks and charges change only at the S3 decision of their own entry. Only
  // a wait for the op's own MSHR is marked, so a wait for the buffer alone (a
  // full-line write with a dirty victim, for example) never sleeps. A new entry
  // chained behind a marked or charged tail is charged to that tail's tenant,
  // and a requeued entry that still waits for the one ahead keeps its charge.
  assign mark_write = insert_valid || requeue_valid || release_valid;
  assign mark_idx = insert_valid ? insert_idx : decide_idx;
  assign mark_new = (insert_valid || requeue_valid) && wait_kind == WAIT_RESOURCE &&
      !wait_ready && mshr_wait;
  assign mark_old = (requeue_valid || release_valid) && marked[decide_idx];
  assign charge_old = (requeue_valid || release_valid) && charged[decide_idx];
  always_comb begin
    charge_new = 1'b0;
    new_tenant = decide_tenant;
    if (insert_valid && wait_kind == WAIT_PREVIOUS && insert_prev_valid) begin
      charge_new = marked[insert_prev_idx] || charged[insert_prev_idx];
      new_tenant = marked[insert_prev_idx] ? entry_tenant[insert_prev_idx] :
          charge_tenant[insert_prev_idx];
    end else if (requeue_valid && wait_kind == WAIT_PREVIOUS) begin
      charge_new = charged[decide_idx];
      new_tenant = charge_tenant[decide_idx];
    end
  end
  assign old_tenant = mark_old ? decide_tenant : charge_tenant[decide_idx];

  // One entry changes per cycle. It may move from one tenant's count to
  // another's, for example when a charged entry now waits for its own MSHR.
  assign count_new = mark_new || charge_new;
  assign count_old = mark_old || charge_old;
  assign count_keep = count_new && count_old && new_tenant == old_tenant;

  // The counts step by a select between values summed from the flops, since
  // the entry's change is known only late in the decision cycle
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      waiting_plus[t] = waiting[t] + 1'b1;
      waiting_minus[t] = waiting[t] - 1'b1;
      waiting_up[t] = !count_keep && count_new && new_tenant == TENANT_W'(t);
      waiting_down[t] = !count_keep && count_old && old_tenant == TENANT_W'(t);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked <= '0;
      charged <= '0;
      waiting <= '0;
      waiting_total <= '0;
    end else begin
      if (mark_write) begin
        marked[mark_idx]  <= mark_new;
        charged[mark_idx] <= charge_new;
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (waiting_up[t]) begin
          waiting[t] <= waiting_plus[t];
        end else if (waiting_down[t]) begin
          waiting[t] <= waiting_minus[t];
        end
      end
      if (count_new && !count_old) begin
        waiting_total <= waiting_total + 1'b1;
      end else if (count_old && !count_new) begin
        waiting_total <= waiting_total - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert_valid) begin
      entry_tenant[insert_idx] <= decide_tenant;
    end
    if (mark_write) begin
      charge_tenant[mark_idx] <= new_tenant;
    end
  end

  // Hold to the crossbar
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        hold[t] <= waiting[t] != '0 && (waiting[t] >= REPLAY_COUNT_W'(HOLD_SHARE) ||
                                        waiting_total >= REPLAY_COUNT_W'(HOLD_TOTAL));
      end
    end
  end

  // Whether each tenant could take an MSHR now, by the reservation rule. It is
  // registered from registered counts, so it can be two cycles stale. A stale
  // yes costs one replay that waits again, and a stale no only delays the
  // wake, because the bit follows the counts once they stop changing.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      logic [RESERVED_W-1:0] level[2*NUM_TENANTS];
      for (int t = 0; t < NUM_TENANTS; t++) begin
        level[NUM_TENANTS+t] = (mshr_min[t] > tenant_count[t]) ?
            RESERVED_W'(mshr_min[t] - tenant_count[t]) : '0;
      end
      for (int n = NUM_TENANTS - 1; n >= 1; n--) begin
        level[n] = level[2*n] + level[2*n+1];
      end
      level[0] = '0;
      reserved <= level[1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      can_take <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        can_take[t] <= tenant_count[t] < mshr_max[t] &&
            (tenant_count[t] < mshr_min[t] || RESERVED_W'(free_count) > reserved);
      end
    end
  end

  // One marked replay per tenant in the pipeline. Its bit clears two cycles
  // after its decision, when an MSHR it took shows in can_take, to avoid a
  // second replay of the tenant on a stale yes.
  assign replay_done = decide_valid && decide_replay && marked[decide_idx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_delay <= '0;
      done_tenant[0] <= '0;
      done_tenant[1] <= '0;
      replay_out <= '0;
    end else begin
      done_delay <= {done_delay[0], replay_done};
      done_tenant[0] <= decide_tenant;
      done_tenant[1] <= done_tenant[0];
      if (done_delay[1]) begin
        replay_out[done_tenant[1]] <= 1'b0;
      end
      if (pick_valid && pick_take && marked[pick_idx]) begin
        replay_out[entry_tenant[pick_idx]] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      sleep[i] = marked[i] && (!can_take[entry_tenant[i]] || replay_out[entry_tenant[i]]);
    end
  end

endmodule
