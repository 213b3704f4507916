// Hotness tracker testbench: four lanes of reports and a migration engine
// model against the reference model in tb_hot_model_pkg
module tb_hot;
  import akm_pkg::*;
  import akm_hot_pkg::*;
  import tb_hot_model_pkg::*;

  typedef struct {
    bit valid;
    bit [25:0] page;
    bit [3:0] tenant;
    bit in_hbm;
  } report_t;

  // How the model learns of table operations: from the reports as they are
  // taken (directed tests with quiet gaps), or from the operations as they
  // enter the update stage of each sub-table
  typedef enum {
    FEED_REPORTS,
    FEED_OPERATIONS
  } feed_e;

  logic clk;
  logic rst_n;
  longint cycle;
  longint cycle_limit;
  string test_name;
  int errors;

  akm_cfg_if cfg ();
  akm_hot_report_if report[NUM_BANKS] ();
  akm_candidate_if cand ();
  akm_tier_stat_if stat ();

  akm_hot dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .report(report),
      .cand(cand),
      .stat(stat)
  );

  hot_model model;
  feed_e feed;

  // Debug trace of one page
  bit trace_on;
  bit [25:0] trace_page;

  // Stimulus
  report_t lane_queue[NUM_BANKS][$];
  longint accesses_taken;
  longint accesses_refused;
  longint ready_cycle;

  // Migration engine model
  bit auto_pop;
  int pop_percent;
  int drop_percent;
  int pop_pointer;
  int last_pop;
  int last_pop_next;
  bit [25:0] popped_page[$];
  bit [3:0] popped_tenant[$];
  longint pops;
  longint drops_sent;
  bit drop_request;
  bit [25:0] drop_request_page;
  bit [3:0] drop_request_tenant;

  // Observed results
  longint untracked_seen;
  longint dropped_seen;
  longint combined_count_sum;
  longint overflow_updates;
  longint table_updates;
  longint sweep_ops;
  longint sweep_mark;
  longint sweep_done_cycle;

  // Taps on the design for the model feed and the conservation checks
  logic [HOT_SUBTABLES-1:0] tap_update_valid;
  akm_hot_req_t tap_update_req[HOT_SUBTABLES];
  logic [NUM_BANKS-1:0] tap_combined_valid;
  logic [NUM_BANKS-1:0] tap_combined_taken;
  akm_hot_update_t [NUM_BANKS-1:0] tap_combined;

  for (genvar sub = 0; sub < HOT_SUBTABLES; sub++) begin : g_tap
    assign tap_update_valid[sub] = dut.g_sub[sub].u_sub.update_valid;
    assign tap_update_req[sub]   = dut.g_sub[sub].u_sub.update_req;

    function automatic akm_hot_set_t peek(input int set);
      return dut.g_sub[sub].u_sub.u_table.g_behavioural.memory[set];
    endfunction
  end

  assign tap_combined_valid = dut.combined_valid;
  assign tap_combined_taken = dut.combined_taken;
  assign tap_combined = dut.combined;

  // Clock and cycle watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $display("ERROR watchdog: test not done after %0d cycles", cycle_limit);
      $fatal(1);
    end
  end

  // Lane drivers: one report per lane per cycle from the lane queues
  logic [NUM_BANKS-1:0] drive_valid;
  logic [NUM_BANKS-1:0][PAGE_W-1:0] drive_page;
  logic [NUM_BANKS-1:0][TENANT_W-1:0] drive_tenant;
  logic [NUM_BANKS-1:0] drive_in_hbm;

  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_drive
    assign report[lane].valid  = drive_valid[lane];
    assign report[lane].page   = drive_page[lane];
    assign report[lane].tenant = drive_tenant[lane];
    assign report[lane].in_hbm = drive_in_hbm[lane];
  end

  always @(posedge clk) begin
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      report_t item;
      item.valid  = 1'b0;
      item.page   = '0;
      item.tenant = '0;
      item.in_hbm = 1'b0;
      if (lane_queue[lane].size() != 0) begin
        item = lane_queue[lane].pop_front();
      end
      drive_valid[lane]  <= item.valid;
      drive_page[lane]   <= item.page;
      drive_tenant[lane] <= item.tenant;
      drive_in_hbm[lane] <= item.in_hbm;
    end
  end

  // Reports taken, with the model fed in report order
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        if (drive_valid[lane]) begin
          if (trace_on && (drive_page[lane] == trace_page)) begin
            $display("trace %0d: lane %0d reports, ready %0d", cycle, lane, stat.hot_ready);
          end
          if (stat.hot_ready) begin
            accesses_taken++;
            if (feed == FEED_REPORTS) begin
              model.update(drive_page[lane], drive_tenant[lane], drive_in_hbm[lane], 1);
            end
          end else begin
            accesses_refused++;
          end
        end
      end
    end
  end

  // Combiner output: every update is queued or lost, never both
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        if (tap_combined_valid[lane]) begin
          if (trace_on && (tap_combined[lane].page == trace_page)) begin
            $display("trace %0d: combined on lane %0d, count %0d, taken %0d", cycle, lane,
                     tap_combined[lane].count, tap_combined_taken[lane]);
          end
          combined_count_sum += tap_combined[lane].count;
          if (!tap_combined_taken[lane]) begin
            overflow_updates++;
          end
        end
      end
    end
  end

  // Control counters
  always @(posedge clk) begin
    if (rst_n) begin
      untracked_seen += stat.untracked;
      dropped_seen += stat.hot_dropped;
    end
  end

  // Pops and table operations in cycle order. A pop of cycle c frees its
  // place for the operations that enter the update stage in cycle c.
  always @(posedge clk) begin
    if (rst_n) begin
      if (cand.pop_valid) begin
        check_pop(cand.pop_tenant, cand.head_page[cand.pop_tenant]);
      end
      if (cand.drop_valid && (feed == FEED_REPORTS)) begin
        model.drop(cand.drop_page, cand.drop_tenant);
      end
      for (int sub = 0; sub < HOT_SUBTABLES; sub++) begin
        if (tap_update_valid[sub]) begin
          apply_operation(sub, tap_update_req[sub]);
        end
      end
    end
  end

  task automatic check_pop(input bit [3:0] tenant, input bit [25:0] page);
    pops++;
    if (model.queue[tenant].size() == 0) begin
      $display("ERROR cycle %0d: pop of tenant %0d page %h, model queue empty", cycle, tenant,
               page);
      errors++;
    end else begin
      if (model.queue[tenant][0] != page) begin
        $display("ERROR cycle %0d: tenant %0d head %h, model head %h", cycle, tenant, page,
                 model.queue[tenant][0]);
        errors++;
      end
      void'(model.queue[tenant].pop_front());
    end
    popped_page.push_back(page);
    popped_tenant.push_back(tenant);
  endtask

  task automatic apply_operation(input int sub, input akm_hot_req_t req);
    if (trace_on && ((req.op == HOT_OP_SWEEP) ? (req.set == hot_set_of(
            trace_page
        )) && (sub == int'(hot_sub_of(
            trace_page
        ))) : (req.update.page == trace_page))) begin
      $display("trace %0d: operation %s count %0d in sub-table %0d, model counter %0d", cycle,
               req.op.name(), req.update.count, sub, model.count_of(trace_page));
    end
    if (req.op == HOT_OP_SWEEP) begin
      sweep_ops++;
      if (sweep_ops == sweep_mark) begin
        sweep_done_cycle = cycle;
      end
      if (feed == FEED_OPERATIONS) begin
        model.sweep_set(sub, int'(req.set));
      end
      return;
    end
    if (hot_sub_of(req.update.page) != HOT_SUB_W'(sub)) begin
      $display("ERROR cycle %0d: page %h in sub-table %0d", cycle, req.update.page, sub);
      errors++;
    end
    if (req.op == HOT_OP_UPDATE) begin
      table_updates++;
    end
    if (feed != FEED_OPERATIONS) begin
      return;
    end
    if (req.op == HOT_OP_UPDATE) begin
      model.update(req.update.page, req.update.tenant, req.update.in_hbm, req.update.count);
    end else begin
      model.drop(req.update.page, req.update.tenant);
    end
  endtask

  // Migration engine model: pops heads round robin and gives some back. The
  // directed tests drive the candidate port themselves while it is off.
  always @(posedge clk) begin
    bit popped;
    popped = 1'b0;
    last_pop_next = -1;
    if (auto_pop) begin
      cand.pop_valid  <= 1'b0;
      cand.drop_valid <= 1'b0;
      if (rst_n && ($urandom_range(99) < pop_percent)) begin
        for (int step = 0; step < NUM_TENANTS; step++) begin
          int tenant;
          tenant = (pop_pointer + step) % NUM_TENANTS;
          // The heads seen here are a cycle old, so the tenant popped last
          // cycle waits a turn
          if (!popped && cand.head_valid[tenant] && (tenant != last_pop)) begin
            cand.pop_valid  <= 1'b1;
            cand.pop_tenant <= 4'(tenant);
            pop_pointer = (tenant + 1) % NUM_TENANTS;
            popped = 1'b1;
            last_pop_next = tenant;
            if (!drop_request && ($urandom_range(99) < drop_percent)) begin
              drop_request = 1'b1;
              drop_request_page = cand.head_page[tenant];
              drop_request_tenant = 4'(tenant);
            end
          end
        end
      end
      if (rst_n && drop_request && !popped) begin
        cand.drop_valid  <= 1'b1;
        cand.drop_page   <= drop_request_page;
        cand.drop_tenant <= drop_request_tenant;
        drop_request = 1'b0;
        drops_sent++;
      end
    end
    last_pop = last_pop_next;
  end

  // Stimulus helpers
  function automatic report_t make_report(input bit [25:0] page, input bit [3:0] tenant,
                                          input bit in_hbm);
    report_t item;
    item.valid  = 1'b1;
    item.page   = page;
    item.tenant = tenant;
    item.in_hbm = in_hbm;
    return item;
  endfunction

  function automatic report_t idle_report();
    report_t item;
    item.valid  = 1'b0;
    item.page   = '0;
    item.tenant = '0;
    item.in_hbm = 1'b0;
    return item;
  endfunction

  // A page in the given sub-table and set, told apart by its tag
  function automatic bit [25:0] page_at(input int sub, input int set, input int tag);
    bit [25:0] page;
    page = {HOT_TAG_W'(tag), HOT_SET_W'(set), 2'b00};
    page[1:0] = 2'(sub) ^ page[9:8];
    return page;
  endfunction

  function automatic bit [25:0] page_of_way(input int sub, input int set,
                                            input bit [HOT_TAG_W-1:0] tag);
    return page_at(sub, set, int'(tag));
  endfunction

  function automatic bit lanes_idle();
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      if (lane_queue[lane].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // One report on one lane, then enough quiet cycles for it to reach the table
  task automatic send_one(input int lane, input bit [25:0] page, input bit [3:0] tenant,
                          input bit in_hbm);
    lane_queue[lane].push_back(make_report(page, tenant, in_hbm));
    wait_quiet(30);
  endtask

  task automatic wait_quiet(input int cycles);
    while (!lanes_idle()) begin
      @(posedge clk);
    end
    repeat (cycles) @(posedge clk);
  endtask

  task automatic send_drop(input bit [25:0] page, input bit [3:0] tenant);
    @(posedge clk);
    cand.drop_valid  <= 1'b1;
    cand.drop_page   <= page;
    cand.drop_tenant <= tenant;
    drops_sent++;
    @(posedge clk);
    cand.drop_valid <= 1'b0;
    wait_quiet(30);
  endtask

  task automatic pop_tenant(input bit [3:0] tenant);
    @(posedge clk);
    cand.pop_valid  <= 1'b1;
    cand.pop_tenant <= tenant;
    @(posedge clk);
    cand.pop_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_ready();
    while (!stat.hot_ready) begin
      @(posedge clk);
    end
  endtask

  // Design table against the model, way by way
  function automatic akm_hot_set_t peek_set(input int sub, input int set);
    case (sub)
      0: return g_tap[0].peek(set);
      1: return g_tap[1].peek(set);
      2: return g_tap[2].peek(set);
      default: return g_tap[3].peek(set);
    endcase
  endfunction

  function automatic int compare_table(input string where);
    int mismatches;
    mismatches = 0;
    for (int sub = 0; sub < HOT_SUBTABLES; sub++) begin
      for (int set = 0; set < HOT_SETS_PER_SUB; set++) begin
        akm_hot_set_t stored;
        stored = peek_set(sub, set);
        for (int way = 0; way < HOT_WAYS; way++) begin
          way_t expect_way;
          bit   same;
          expect_way = model.table_ways[sub][set][way];
          same = (stored[way].valid == expect_way.valid);
          if (same && expect_way.valid) begin
            same = (stored[way].tenant == expect_way.tenant)
                && (int'(stored[way].count) == int'(expect_way.count))
                && (page_of_way(sub, set, stored[way].tag) == expect_way.page);
          end
          if (!same) begin
            if (mismatches < 10) begin
              $display(
                  "ERROR %s: sub %0d set %0d way %0d is %0d/%h/t%0d/%0d, model %0d/%h/t%0d/%0d",
                  where, sub, set, way, stored[way].valid, page_of_way(sub, set, stored[way].tag),
                  stored[way].tenant, stored[way].count, expect_way.valid, expect_way.page,
                  expect_way.tenant, expect_way.count);
            end
            mismatches++;
          end
        end
      end
    end
    return mismatches;
  endfunction

  // Counter of a page in the stored, -1 when it is not tracked
  function automatic int design_count(input bit [25:0] page);
    akm_hot_set_t stored;
    int sub;
    int set;
    sub = int'(hot_sub_of(page));
    set = int'(hot_set_of(page));
    stored = peek_set(sub, set);
    for (int way = 0; way < HOT_WAYS; way++) begin
      if (stored[way].valid && (page_of_way(sub, set, stored[way].tag) == page)) begin
        return int'(stored[way].count);
      end
    end
    return -1;
  endfunction

  // End-of-test checks shared by every test
  task automatic final_checks();
    int mismatches;
    wait_quiet(60);
    mismatches = compare_table(test_name);
    if (mismatches != 0) begin
      $display("ERROR %0d table ways differ from the model", mismatches);
      errors++;
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (int'(dut.entries[tenant]) != int'(model.entries[tenant])) begin
        $display("ERROR tenant %0d holds %0d entries, model %0d", tenant, dut.entries[tenant],
                 model.entries[tenant]);
        errors++;
      end
      if (cand.head_valid[tenant] != (model.queue[tenant].size() != 0)) begin
        $display("ERROR tenant %0d head valid %0d, model queue %0d", tenant,
                 cand.head_valid[tenant], model.queue[tenant].size());
        errors++;
      end else if (cand.head_valid[tenant] && (cand.head_page[tenant] != model.queue[tenant][0]))
      begin
        $display("ERROR tenant %0d head %h, model %h", tenant, cand.head_page[tenant],
                 model.queue[tenant][0]);
        errors++;
      end
    end
    if (combined_count_sum != accesses_taken) begin
      $display("ERROR %0d accesses taken, the combiner passed on %0d", accesses_taken,
               combined_count_sum);
      errors++;
    end
    if (untracked_seen != overflow_updates + model.untracked_quota) begin
      $display("ERROR UNTRACKED %0d, expected %0d lost and %0d over quota", untracked_seen,
               overflow_updates, model.untracked_quota);
      errors++;
    end
    if (dropped_seen != model.dropped) begin
      $display("ERROR DROPPED_CANDIDATES %0d, model %0d", dropped_seen, model.dropped);
      errors++;
    end
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    model.reset();
    untracked_seen = 0;
    dropped_seen = 0;
    combined_count_sum = 0;
    overflow_updates = 0;
    accesses_taken = 0;
    popped_page.delete();
    popped_tenant.delete();
    drop_request = 1'b0;
  endtask

  `include "tb_hot_tests.svh"

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    cycle_limit = 200000;
    void'($value$plusargs("CYCLE_LIMIT=%d", cycle_limit));
    trace_on = $value$plusargs("TRACE_PAGE=%h", trace_page);
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    model = new();
    feed = FEED_REPORTS;
    auto_pop = 1'b0;
    pop_percent = 0;
    drop_percent = 0;
    pop_pointer = 0;
    last_pop = -1;
    drop_request = 1'b0;
    accesses_taken = 0;
    accesses_refused = 0;
    untracked_seen = 0;
    dropped_seen = 0;
    combined_count_sum = 0;
    overflow_updates = 0;
    table_updates = 0;
    sweep_ops = 0;
    sweep_mark = -1;
    sweep_done_cycle = 0;
    pops = 0;
    drops_sent = 0;

    cfg.cfg = '0;
    cfg.cfg.traffic_enable = 1'b1;
    cfg.cfg.epoch_cycles = '0;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      cfg.cfg.hot_threshold[tenant] = RESET_HOT_THRESHOLD;
      cfg.cfg.hot_quota[tenant] = RESET_HOT_QUOTA;
    end
    cand.pop_valid   = 1'b0;
    cand.pop_tenant  = '0;
    cand.drop_valid  = 1'b0;
    cand.drop_page   = '0;
    cand.drop_tenant = '0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_ready();
    ready_cycle = cycle;

    case (test_name)
      "counting": test_counting();
      "threshold": test_threshold();
      "quota": test_quota();
      "share_full": test_share_full();
      "pop_order": test_pop_order();
      "sweep_load": test_sweep_load();
      "overflow": test_overflow();
      "reset": test_reset();
      "random": test_random();
      "dropped_burst": test_dropped_burst();
      "drop_burst": test_drop_burst();
      default: begin
        $display("ERROR unknown test %s", test_name);
        errors++;
      end
    endcase

    final_checks();
    if (accesses_taken == 0) begin
      $display("ERROR no report was taken");
      errors++;
    end
    if (errors == 0) begin
      $display("%s finished after %0d cycles: %0d accesses, %0d table updates, %0d pops",
               test_name, cycle, accesses_taken, table_updates, pops);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
