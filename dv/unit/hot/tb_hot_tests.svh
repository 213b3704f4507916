// Hotness tracker tests, included in tb_hot

// Stream a page on all four lanes, each lane sending its share back to back
task automatic stream_page(input bit [25:0] page, input bit [3:0] tenant, input bit in_hbm,
                           input int per_lane);
  for (int lane = 0; lane < NUM_BANKS; lane++) begin
    for (int index = 0; index < per_lane; index++) begin
      lane_queue[lane].push_back(make_report(page, tenant, in_hbm));
    end
  end
endtask

function automatic bit [25:0] random_page();
  return 26'($urandom());
endfunction

function automatic void expect_count(input bit [25:0] page, input int expected, input string what);
  int actual;
  actual = design_count(page);
  if (actual != expected) begin
    $display("ERROR %s: page %h counter %0d, expected %0d", what, page, actual, expected);
    errors++;
  end
endfunction

function automatic void expect_entries(input int tenant, input int expected);
  if (int'(dut.entries[tenant]) != expected) begin
    $display("ERROR tenant %0d holds %0d entries, expected %0d", tenant, dut.entries[tenant],
             expected);
    errors++;
  end
endfunction

// Streams cost a few updates, and counts are exact
task automatic test_counting();
  bit [25:0] pages[$];
  longint accesses_before;
  longint updates_before;
  longint streamed;
  longint used;

  for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
    cfg.cfg.hot_threshold[tenant] = '0;
    model.threshold[tenant] = 0;
  end

  // Whole pages streamed on all four lanes
  for (int index = 0; index < 24; index++) begin
    pages.push_back(page_at(index % 4, 17 * index + 3, index));
  end
  accesses_before = accesses_taken;
  updates_before  = table_updates;
  foreach (pages[index]) begin
    stream_page(pages[index], 4'(index % 3), 1'b0, 16);
  end
  wait_quiet(60);
  streamed = accesses_taken - accesses_before;
  used = table_updates - updates_before;
  $display("counting: %0d streamed accesses took %0d table updates", streamed, used);
  if (used * 16 > streamed) begin
    $display("ERROR streamed pages took %0d updates for %0d accesses (limit one in 16)", used,
             streamed);
    errors++;
  end
  foreach (pages[index]) begin
    expect_count(pages[index], 64, "stream");
  end

  // Interleaved streams, one page per lane
  for (int round = 0; round < 40; round++) begin
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      lane_queue[lane].push_back(make_report(pages[lane], 4'(lane % 3), 1'b0));
    end
    if (round % 7 == 3) begin
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        lane_queue[lane].push_back(idle_report());
      end
    end
  end
  wait_quiet(60);
  for (int lane = 0; lane < NUM_BANKS; lane++) begin
    expect_count(pages[lane], 104, "interleaved");
  end

  // A single lane keeps going past the counter's range
  for (int index = 0; index < 300; index++) begin
    lane_queue[2].push_back(make_report(pages[10], 4'(1), 1'b0));
  end
  wait_quiet(60);
  expect_count(pages[10], 255, "saturated");

  // Random pages, each in a set of its own, at a rate the table keeps up with
  for (int index = 0; index < 96; index++) begin
    pages.push_back(page_at(index % 4, 5 * index + 200, 3 + index % 5));
  end
  for (int index = 0; index < 2000; index++) begin
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      if ($urandom_range(9) < 6) begin
        lane_queue[lane].push_back(idle_report());
      end else begin
        begin
          int pick;
          pick = 24 + $urandom_range(95);
          lane_queue[lane].push_back(make_report(pages[pick], 4'(pick % 16), 1'b0));
        end
      end
    end
  end
  wait_quiet(60);
  if (overflow_updates != 0) begin
    $display("ERROR test setup: %0d updates lost to full queues", overflow_updates);
    errors++;
  end
endtask

// One candidate per crossing, none for pages in HBM or with a zero threshold
task automatic test_threshold();
  bit [25:0] page_ddr;
  bit [25:0] page_hbm;
  bit [25:0] page_stream;
  bit [25:0] page_late;
  bit [25:0] page_off;
  bit [25:0] page_mixed;

  cfg.cfg.hot_threshold[2] = 8'd10;
  model.threshold[2] = 10;
  cfg.cfg.hot_threshold[9] = 8'd0;
  model.threshold[9] = 0;
  page_ddr = page_at(1, 40, 5);
  page_hbm = page_at(2, 41, 6);
  page_stream = page_at(3, 42, 7);
  page_late = page_at(0, 43, 8);
  page_off = page_at(1, 44, 9);
  page_mixed = page_at(2, 45, 10);

  for (int index = 0; index < 25; index++) begin
    send_one(index % NUM_BANKS, page_ddr, 4'd2, 1'b0);
    if ((index == 8) && cand.head_valid[2]) begin
      $display("ERROR candidate after 9 accesses, threshold 10");
      errors++;
    end
    if ((index == 9) && !(cand.head_valid[2] && (cand.head_page[2] == page_ddr))) begin
      $display("ERROR no candidate when the counter reached the threshold");
      errors++;
    end
  end
  if (dut.cand_depth[2] != 1) begin
    $display("ERROR tenant 2 has %0d candidates after one crossing", dut.cand_depth[2]);
    errors++;
  end

  for (int index = 0; index < 25; index++) begin
    send_one(index % NUM_BANKS, page_hbm, 4'd2, 1'b1);
  end
  if (dut.cand_depth[2] != 1) begin
    $display("ERROR a page in HBM became a candidate");
    errors++;
  end

  // A streamed page crosses once even with merged counts
  stream_page(page_stream, 4'd2, 1'b0, 10);
  wait_quiet(60);
  if (dut.cand_depth[2] != 2) begin
    $display("ERROR streamed page: tenant 2 has %0d candidates, expected 2", dut.cand_depth[2]);
    errors++;
  end

  // Crossing in HBM counts as the crossing, so later DDR5 accesses add none
  for (int index = 0; index < 12; index++) begin
    send_one(0, page_late, 4'd2, 1'b1);
  end
  for (int index = 0; index < 12; index++) begin
    send_one(1, page_late, 4'd2, 1'b0);
  end
  if (dut.cand_depth[2] != 2) begin
    $display("ERROR page that crossed in HBM became a candidate later");
    errors++;
  end

  // Nine reports in HBM and one in DDR5 back to back on one lane: the last
  // one crosses
  for (int index = 0; index < 9; index++) begin
    lane_queue[3].push_back(make_report(page_mixed, 4'd2, 1'b1));
  end
  lane_queue[3].push_back(make_report(page_mixed, 4'd2, 1'b0));
  wait_quiet(60);
  if (dut.cand_depth[2] != 3) begin
    $display("ERROR page crossing on its DDR5 report: tenant 2 has %0d candidates, expected 3",
             dut.cand_depth[2]);
    errors++;
  end

  for (int index = 0; index < 30; index++) begin
    send_one(2, page_off, 4'd9, 1'b0);
  end
  if (cand.head_valid[9]) begin
    $display("ERROR candidate for a tenant with threshold zero");
    errors++;
  end

  pop_tenant(4'd2);
  pop_tenant(4'd2);
  pop_tenant(4'd2);
endtask

// Quotas: replacement of a tenant's own entry, untracked pages, victims of
// tenants over quota
task automatic test_quota();
  bit [25:0] own[3];
  bit [25:0] replacing;
  bit [25:0] refused;
  bit [25:0] full_set[8];
  bit [25:0] newcomer;
  bit [25:0] second;
  longint untracked_before;

  feed = FEED_OPERATIONS;
  cfg.cfg.hot_quota[3] = 15'd3;
  model.quota[3] = 3;

  own[0] = page_at(0, 100, 1);
  own[1] = page_at(1, 101, 1);
  own[2] = page_at(2, 102, 1);
  for (int index = 0; index < 3; index++) begin
    for (int repeat_count = 0; repeat_count <= index + 2; repeat_count++) begin
      send_one(0, own[index], 4'd3, 1'b1);
    end
    send_one(1, page_at(1, 101, 9 + index), 4'd11, 1'b1);
  end
  expect_entries(3, 3);

  // At quota: the new page takes the tenant's own entry in its set
  replacing = page_at(1, 101, 2);
  send_one(2, replacing, 4'd3, 1'b1);
  expect_count(replacing, 1, "own replacement");
  expect_count(own[1], -1, "replaced page");
  expect_entries(3, 3);

  // At quota with no entry of its own in the set: not tracked
  untracked_before = model.untracked_quota;
  refused = page_at(3, 103, 1);
  send_one(3, refused, 4'd3, 1'b1);
  expect_count(refused, -1, "refused page");
  if (model.untracked_quota != untracked_before + 1) begin
    $display("ERROR model did not count the refused page");
    errors++;
  end
  wait_quiet(10);
  if (untracked_seen != untracked_before + 1) begin
    $display("ERROR UNTRACKED %0d after one refused page, expected %0d", untracked_seen,
             untracked_before + 1);
    errors++;
  end

  // Back to back on one lane, the tenant at quota loses its report and the
  // next tenant's report of the same page takes an entry
  untracked_before = model.untracked_quota;
  refused = page_at(3, 104, 1);
  lane_queue[3].push_back(make_report(refused, 4'd3, 1'b1));
  lane_queue[3].push_back(make_report(refused, 4'd12, 1'b1));
  wait_quiet(30);
  expect_count(refused, 1, "page of two tenants");
  if (model.untracked_quota != untracked_before + 1) begin
    $display("ERROR model counted %0d refused reports, expected 1",
             model.untracked_quota - untracked_before);
    errors++;
  end

  // A full set of tenant 4, which then goes over a lowered quota
  for (int way = 0; way < HOT_WAYS; way++) begin
    full_set[way] = page_at(0, 200, 20 + way);
    for (int repeat_count = 0; repeat_count < way + 2; repeat_count++) begin
      send_one(way % NUM_BANKS, full_set[way], 4'd4, 1'b1);
    end
  end
  expect_entries(4, 8);
  cfg.cfg.hot_quota[4] = 15'd4;
  model.quota[4] = 4;
  wait_quiet(5);
  newcomer = page_at(0, 200, 40);
  send_one(0, newcomer, 4'd5, 1'b1);
  expect_count(newcomer, 1, "newcomer over a tenant over quota");
  expect_count(full_set[0], -1, "lowest entry of the tenant over quota");
  expect_entries(4, 7);
  expect_entries(5, 1);

  // Nobody over quota: the lowest entry in the set goes, here the newcomer
  cfg.cfg.hot_quota[4] = RESET_HOT_QUOTA;
  model.quota[4] = RESET_HOT_QUOTA;
  wait_quiet(5);
  second = page_at(0, 200, 41);
  send_one(1, second, 4'd6, 1'b1);
  expect_count(second, 1, "second newcomer");
  expect_count(newcomer, -1, "lowest entry in the set");
  expect_entries(5, 0);
  expect_entries(6, 1);

  // A quota of zero tracks nothing
  cfg.cfg.hot_quota[7] = '0;
  model.quota[7] = 0;
  wait_quiet(5);
  for (int index = 0; index < 10; index++) begin
    send_one(index % NUM_BANKS, page_at(index % 4, 300 + index, 3), 4'd7, 1'b1);
  end
  expect_entries(7, 0);

  // A burst of new pages on four lanes against a quota of five
  cfg.cfg.hot_quota[8] = 15'd5;
  model.quota[8] = 5;
  wait_quiet(5);
  for (int index = 0; index < 64; index++) begin
    lane_queue[index%NUM_BANKS].push_back(make_report(
                                          page_at((index / 4) % 4, 400 + index, 5), 4'd8, 1'b1));
  end
  wait_quiet(60);
  expect_entries(8, 5);
endtask

// A full share drops candidates and halves their counters; the migration
// engine's drops do the same
task automatic test_share_full();
  bit [25:0] pages[6];
  bit [25:0] stranger;

  cfg.cfg.hot_threshold[5] = 8'd4;
  model.threshold[5] = 4;
  for (int index = 0; index < 6; index++) begin
    pages[index] = page_at(index % 4, 60 + index, 3);
    for (int repeat_count = 0; repeat_count < 4; repeat_count++) begin
      send_one(repeat_count, pages[index], 4'd5, 1'b0);
    end
  end
  if ((dut.cand_depth[5] != 4) || (dropped_seen != 2)) begin
    $display("ERROR share of four: %0d queued, %0d dropped, expected 4 and 2", dut.cand_depth[5],
             dropped_seen);
    errors++;
  end
  expect_count(pages[4], 2, "dropped candidate");
  expect_count(pages[5], 2, "dropped candidate");
  expect_count(pages[0], 4, "queued candidate");

  // Crossing again with the share still full
  send_one(0, pages[4], 4'd5, 1'b0);
  send_one(1, pages[4], 4'd5, 1'b0);
  expect_count(pages[4], 2, "dropped again");
  if (dropped_seen != 3) begin
    $display("ERROR DROPPED_CANDIDATES %0d, expected 3", dropped_seen);
    errors++;
  end

  // The engine takes the head and gives it back
  pop_tenant(4'd5);
  send_drop(pages[0], 4'd5);
  expect_count(pages[0], 2, "page given back");

  // Now there is room for the next crossing
  send_one(2, pages[4], 4'd5, 1'b0);
  send_one(3, pages[4], 4'd5, 1'b0);
  expect_count(pages[4], 4, "queued after room");
  if (dut.cand_depth[5] != 4) begin
    $display("ERROR tenant 5 has %0d candidates, expected 4", dut.cand_depth[5]);
    errors++;
  end

  // A drop of a page that is not tracked changes nothing
  stranger = page_at(1, 90, 9);
  send_drop(stranger, 4'd5);
  expect_count(stranger, -1, "untracked drop");

  // The migration engine drains the share in order
  for (int index = 0; index < 4; index++) begin
    pop_tenant(4'd5);
  end
endtask

// Candidates of every tenant, popped from the engine side in any order
task automatic test_pop_order();
  bit [25:0] sent[NUM_TENANTS][$];

  feed = FEED_OPERATIONS;
  for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
    cfg.cfg.hot_threshold[tenant] = 8'd2;
    model.threshold[tenant] = 2;
  end

  // Tenant t sends on lane t mod 4, with a gap between its pages
  for (int index = 0; index < 4; index++) begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      bit [25:0] page;
      page = page_at((tenant + index) % 4, 16 * index + tenant, 30 + tenant);
      if (index < 1 + (tenant % 4)) begin
        sent[tenant].push_back(page);
        lane_queue[tenant%NUM_BANKS].push_back(make_report(page, 4'(tenant), 1'b0));
        lane_queue[tenant%NUM_BANKS].push_back(make_report(page, 4'(tenant), 1'b0));
      end
    end
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      for (int gap = 0; gap < 24; gap++) begin
        lane_queue[lane].push_back(idle_report());
      end
    end
  end
  wait_quiet(60);

  // Tenant 7 first, then round robin from tenant 12 down
  for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
    if (dut.cand_depth[tenant] != 1 + (tenant % 4)) begin
      $display("ERROR tenant %0d has %0d candidates, expected %0d", tenant, dut.cand_depth[tenant],
               1 + (tenant % 4));
      errors++;
    end
  end
  while (cand.head_valid[7]) begin
    pop_tenant(4'd7);
  end
  for (int round = 0; round < 4; round++) begin
    for (int step = 0; step < NUM_TENANTS; step++) begin
      int tenant;
      tenant = (12 + NUM_TENANTS - step) % NUM_TENANTS;
      if (cand.head_valid[tenant]) begin
        pop_tenant(4'(tenant));
      end
    end
  end

  // Popped pages against the order each tenant sent them in
  foreach (popped_page[index]) begin
    bit [3:0] tenant;
    tenant = popped_tenant[index];
    if ((sent[tenant].size() == 0) || (sent[tenant][0] != popped_page[index])) begin
      $display("ERROR pop %0d of tenant %0d gave %h out of order", index, tenant,
               popped_page[index]);
      errors++;
    end else begin
      void'(sent[tenant].pop_front());
    end
  end
  for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
    if (sent[tenant].size() != 0) begin
      $display("ERROR tenant %0d has %0d candidates never popped", tenant, sent[tenant].size());
      errors++;
    end
  end

  // Pops under a stream of new candidates
  auto_pop = 1'b1;
  pop_percent = 50;
  for (int index = 0; index < 400; index++) begin
    bit [25:0] page;
    page = page_at($urandom_range(3), $urandom_range(HOT_SETS_PER_SUB - 1), 50 + index);
    lane_queue[index%NUM_BANKS].push_back(make_report(page, 4'($urandom_range(15)), 1'b0));
    lane_queue[index%NUM_BANKS].push_back(make_report(page, 4'($urandom_range(15)), 1'b0));
  end
  wait_quiet(200);
  auto_pop = 1'b0;
  @(posedge clk);
  cand.pop_valid  <= 1'b0;
  cand.drop_valid <= 1'b0;
endtask

// The epoch sweep under full load: every lane reports every cycle
task automatic test_sweep_load();
  localparam int unsigned EPOCH = 20000;
  localparam int unsigned DEADLINE = 8 * HOT_SETS_PER_SUB * HOT_SUBTABLES;
  bit [25:0] quiet[$];
  int quiet_count[$];
  bit [25:0] busy[HOT_SUBTABLES][$];
  longint epoch_cycle;
  longint sweep_before;

  feed = FEED_OPERATIONS;
  for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
    cfg.cfg.hot_threshold[tenant] = '0;
    model.threshold[tenant] = 0;
  end
  cfg.cfg.epoch_cycles = EPOCH_W'(EPOCH);
  epoch_cycle = ready_cycle + EPOCH;

  // Quiet pages with known counts, away from the busy sets
  for (int index = 0; index < 160; index++) begin
    bit [25:0] page;
    page = page_at(index % 4, 64 + index * 2, 3);
    quiet.push_back(page);
    quiet_count.push_back(1 + index % 12);
    for (int repeat_count = 0; repeat_count < 1 + index % 12; repeat_count++) begin
      lane_queue[index%NUM_BANKS].push_back(make_report(page, 4'(index % 16), 1'b0));
    end
    lane_queue[index%NUM_BANKS].push_back(idle_report());
  end

  // Busy pages: eight sets of eight pages in each sub-table, so that updates
  // of one set often follow each other
  for (int sub = 0; sub < HOT_SUBTABLES; sub++) begin
    for (int index = 0; index < 64; index++) begin
      busy[sub].push_back(page_at(sub, index % 8, 100 + index / 8));
    end
  end
  wait_quiet(10);
  if (cycle > epoch_cycle - 200) begin
    $display("ERROR preload ran into the epoch");
    errors++;
  end
  while (cycle < epoch_cycle - 100) begin
    @(posedge clk);
  end

  // Nothing swept before the epoch
  foreach (quiet[index]) begin
    expect_count(quiet[index], quiet_count[index], "before the epoch");
  end

  // Full load from 100 cycles before the epoch to past the deadline
  sweep_before = sweep_ops;
  sweep_mark   = sweep_ops + HOT_SETS_PER_SUB * HOT_SUBTABLES;
  fork
    begin
      while (cycle < epoch_cycle + DEADLINE + 200) begin
        for (int lane = 0; lane < NUM_BANKS; lane++) begin
          if (lane_queue[lane].size() < 2) begin
            lane_queue[lane].push_back(
                make_report(busy[lane][$urandom_range(63)], 4'($urandom_range(15)), 1'b0));
          end
        end
        @(posedge clk);
      end
    end
    begin
      while (cycle < epoch_cycle + DEADLINE) begin
        @(posedge clk);
      end
      foreach (quiet[index]) begin
        expect_count(quiet[index], (quiet_count[index] / 2 == 0) ? -1 : quiet_count[index] / 2,
                     "by the sweep deadline");
      end
      $display("sweep_load: sweep done %0d cycles after the epoch (limit %0d)",
               sweep_done_cycle - epoch_cycle, DEADLINE);
      // The tracker's own bound: a slot every eight cycles per set, plus the
      // wait for the first slot and the way into the update stage
      if (sweep_done_cycle - epoch_cycle > 8 * HOT_SETS_PER_SUB + 16) begin
        $display("ERROR sweep took %0d cycles, more than %0d", sweep_done_cycle - epoch_cycle,
                 8 * HOT_SETS_PER_SUB + 16);
        errors++;
      end
      if (sweep_ops - sweep_before != HOT_SETS_PER_SUB * HOT_SUBTABLES) begin
        $display("ERROR %0d sweep operations by the deadline, expected %0d",
                 sweep_ops - sweep_before, HOT_SETS_PER_SUB * HOT_SUBTABLES);
        errors++;
      end
    end
  join
  $display("sweep_load: %0d updates lost to full queues, %0d sweep operations", overflow_updates,
           sweep_ops);

  // Epochs closer than a sweep: the sweeps run back to back
  cfg.cfg.epoch_cycles = EPOCH_W'(1000);
  sweep_before = sweep_ops;
  repeat (3 * 8 * HOT_SETS_PER_SUB + 40) begin
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      if (lane_queue[lane].size() < 2) begin
        lane_queue[lane].push_back(make_report(
                                   busy[lane][$urandom_range(63)], 4'($urandom_range(15)), 1'b0));
      end
    end
    @(posedge clk);
  end
  if (sweep_ops - sweep_before < 3 * HOT_SETS_PER_SUB * HOT_SUBTABLES) begin
    $display("ERROR back-to-back sweeps: %0d operations in %0d cycles", sweep_ops - sweep_before,
             3 * 8 * HOT_SETS_PER_SUB + 40);
    errors++;
  end
  cfg.cfg.epoch_cycles = '0;
  wait_quiet(8 * HOT_SETS_PER_SUB + 100);
endtask

// Four lanes of distinct pages into two sub-tables: the queues overflow
task automatic test_overflow();
  longint counted;

  feed = FEED_OPERATIONS;
  for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
    cfg.cfg.hot_threshold[tenant] = '0;
    model.threshold[tenant] = 0;
  end

  // Each lane has its own pages, never the same twice in a row, so every
  // report is one update
  for (int index = 0; index < 3000; index++) begin
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      int pick;
      pick = (index * 7 + $urandom_range(5)) % 300;
      lane_queue[lane].push_back(make_report(
                                 page_at(lane % 2, pick, lane * 4 + pick % 4), 4'(lane), 1'b0));
    end
  end
  wait_quiet(100);

  counted = 0;
  for (int sub = 0; sub < HOT_SUBTABLES; sub++) begin
    for (int set = 0; set < HOT_SETS_PER_SUB; set++) begin
      akm_hot_set_t stored;
      stored = peek_set(sub, set);
      for (int way = 0; way < HOT_WAYS; way++) begin
        if (stored[way].valid) begin
          counted += stored[way].count;
        end
      end
    end
  end
  $display("overflow: %0d accesses, %0d counted, UNTRACKED %0d", accesses_taken, counted,
           untracked_seen);
  if (untracked_seen == 0) begin
    $display("ERROR no update was lost under four lanes into two sub-tables");
    errors++;
  end
  if (counted + untracked_seen != accesses_taken) begin
    $display("ERROR %0d counted and %0d untracked, %0d accesses", counted, untracked_seen,
             accesses_taken);
    errors++;
  end
endtask

// Random traffic with the engine popping and dropping candidates
task automatic run_random(input int cycles, input bit [25:0] pool[$]);
  longint stop;
  bit [25:0] stream_page_of[NUM_BANKS];
  int stream_left[NUM_BANKS];
  stop = cycle + cycles;
  for (int lane = 0; lane < NUM_BANKS; lane++) begin
    stream_left[lane] = 0;
  end
  while (cycle < stop) begin
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      if (lane_queue[lane].size() < 2) begin
        bit [25:0] page;
        if (stream_left[lane] != 0) begin
          stream_left[lane]--;
          page = stream_page_of[lane];
        end else begin
          page = pool[$urandom_range(pool.size()-1)];
          if ($urandom_range(15) == 0) begin
            stream_page_of[lane] = page;
            stream_left[lane] = $urandom_range(20);
          end
        end
        case ($urandom_range(
            5
        ))
          0: lane_queue[lane].push_back(idle_report());
          default:
          lane_queue[lane].push_back(make_report(page, 4'(page[5:2]), page[7] && page[12]));
        endcase
      end
    end
    @(posedge clk);
  end
endtask

function automatic void random_settings();
  for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
    int threshold;
    threshold = ($urandom_range(4) == 0) ? 0 : $urandom_range(40, 2);
    cfg.cfg.hot_threshold[tenant] = 8'(threshold);
    model.threshold[tenant] = threshold;
  end
endfunction

function automatic void random_pool(ref bit [25:0] pool[$], input int size);
  pool.delete();
  for (int index = 0; index < size; index++) begin
    // Pages crowd into a quarter of the sets, so sets fill and evict
    pool.push_back(
        page_at($urandom_range(3), $urandom_range(HOT_SETS_PER_SUB / 4 - 1), $urandom_range(4095)));
  end
endfunction

function automatic void check_headroom();
  if (model.min_headroom < 8) begin
    $display("ERROR test setup: a tenant came within %0d entries of its quota", model.min_headroom);
    errors++;
  end
endfunction

task automatic test_random();
  bit [25:0] pool[$];
  feed = FEED_OPERATIONS;
  random_settings();
  cfg.cfg.epoch_cycles = EPOCH_W'(5000);
  random_pool(pool, 3000);
  auto_pop = 1'b1;
  pop_percent = 30;
  drop_percent = 40;
  run_random(10000, pool);

  // A slow engine: shares fill and candidates are dropped
  pop_percent = 2;
  run_random(10000, pool);
  cfg.cfg.epoch_cycles = '0;
  pop_percent = 0;
  wait_quiet(8 * HOT_SETS_PER_SUB + 200);
  check_headroom();
  $display("random: %0d candidates, %0d dropped, %0d pops, %0d drops sent, UNTRACKED %0d",
           model.candidates, model.dropped, pops, drops_sent, untracked_seen);
endtask

// Resets under traffic, with reports in the first cycle after each reset and
// in the first cycle the table is ready
task automatic test_reset();
  bit [25:0] pool[$];
  longint reset_end;
  longint first_ready;

  feed = FEED_OPERATIONS;
  random_settings();
  random_pool(pool, 2000);
  auto_pop = 1'b1;
  pop_percent = 30;
  drop_percent = 30;
  cfg.cfg.epoch_cycles = EPOCH_W'(3000);
  for (int round = 0; round < 4; round++) begin
    run_random(3000 + $urandom_range(3000), pool);
    if (round == 2) begin
      // Reset during the clear that follows another reset
      apply_reset(2);
      repeat ($urandom_range(200, 10)) @(posedge clk);
    end
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      lane_queue[lane].delete();
      for (int index = 0; index < 4; index++) begin
        lane_queue[lane].push_back(make_report(pool[index], 4'd1, 1'b0));
      end
    end
    apply_reset($urandom_range(3, 1));
    reset_end = cycle;
    @(posedge clk);
    if (cand.head_valid != '0) begin
      $display("ERROR candidates left after reset");
      errors++;
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      expect_entries(tenant, 0);
    end

    // Reports wait in the lanes for the first ready cycle
    while (!stat.hot_ready) begin
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        if (lane_queue[lane].size() < 2) begin
          lane_queue[lane].push_back(make_report(pool[lane], 4'd1, 1'b0));
        end
      end
      @(posedge clk);
    end
    first_ready = cycle;
    if (first_ready - reset_end != HOT_SETS_PER_SUB + 1) begin
      $display("ERROR table ready %0d cycles after reset, expected %0d", first_ready - reset_end,
               HOT_SETS_PER_SUB + 1);
      errors++;
    end
    if (accesses_taken != 0) begin
      $display("ERROR %0d accesses taken while the table cleared", accesses_taken);
      errors++;
    end
    ready_cycle = cycle;
  end
  run_random(3000, pool);
  cfg.cfg.epoch_cycles = '0;
  pop_percent = 0;
  wait_quiet(8 * HOT_SETS_PER_SUB + 200);
  check_headroom();
  if (accesses_refused == 0) begin
    $display("ERROR no report arrived while the table cleared");
    errors++;
  end
endtask

// Four candidates dropped in every cycle for longer than the backlog of
// DROPPED_CANDIDATES pulses can hold
task automatic test_dropped_burst();
  bit [25:0] pages[NUM_BANKS][$];

  feed = FEED_OPERATIONS;
  cfg.cfg.hot_threshold[0] = 8'd1;
  model.threshold[0] = 1;

  // Fill tenant 0's share
  for (int index = 0; index < 4; index++) begin
    send_one(0, page_at(index, 500, 1), 4'd0, 1'b0);
  end

  // Every update of a DDR5 page now crosses and is dropped
  for (int lane = 0; lane < NUM_BANKS; lane++) begin
    for (int index = 0; index < 64; index++) begin
      pages[lane].push_back(page_at(lane, index, 2));
    end
  end
  for (int step = 0; step < 25000; step++) begin
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      if (lane_queue[lane].size() < 2) begin
        lane_queue[lane].push_back(make_report(pages[lane][step%64], 4'd0, 1'b0));
      end
    end
    @(posedge clk);
  end
  repeat (4) @(posedge clk);
endtask

// The engine gives back 64 candidates of one set in 64 cycles, first with
// no sweep and then with sweeps running back to back
task automatic test_drop_burst();
  bit [25:0] page;
  bit [25:0] last_page;
  bit [ 3:0] last_tenant;

  feed = FEED_OPERATIONS;
  for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
    cfg.cfg.hot_threshold[tenant] = 8'd1;
    model.threshold[tenant] = 1;
  end

  for (int round = 0; round < 2; round++) begin
    if (round == 1) begin
      cfg.cfg.epoch_cycles = EPOCH_W'(50);
    end

    // Four candidates per tenant, all in one set. Every update crosses, so
    // each one waits two cycles behind the one before it in the read stage.
    for (int index = 0; index < 4; index++) begin
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        lane_queue[0].push_back(
            make_report(page_at(0, 77, 64 * round + 16 * index + tenant), 4'(tenant), 1'b0));
        lane_queue[0].push_back(idle_report());
        lane_queue[0].push_back(idle_report());
      end
    end
    wait_quiet(60);
    if (dut.cand_depth != {NUM_TENANTS{3'd4}}) begin
      $display("ERROR test setup: the candidate queue is not full");
      errors++;
    end

    // Pop one per cycle and give back the page popped the cycle before
    for (int step = 0; step <= 64; step++) begin
      @(posedge clk);
      cand.pop_valid  <= 1'b0;
      cand.drop_valid <= 1'b0;
      if (step < 64) begin
        page = cand.head_page[step%NUM_TENANTS];
        cand.pop_valid  <= 1'b1;
        cand.pop_tenant <= 4'(step % NUM_TENANTS);
      end
      if (step > 0) begin
        cand.drop_valid  <= 1'b1;
        cand.drop_page   <= last_page;
        cand.drop_tenant <= last_tenant;
        drops_sent++;
      end
      last_page   = page;
      last_tenant = 4'(step % NUM_TENANTS);
    end
    @(posedge clk);
    cand.pop_valid  <= 1'b0;
    cand.drop_valid <= 1'b0;
    wait_quiet(200);
  end
  if (sweep_ops == 0) begin
    $display("ERROR test setup: no sweep ran during the second burst");
    errors++;
  end
  cfg.cfg.epoch_cycles = '0;
  wait_quiet(8 * HOT_SETS_PER_SUB + 100);
  $display("drop_burst: %0d drops sent, %0d sweep operations", drops_sent, sweep_ops);
endtask
