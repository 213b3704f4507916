// Tiering tests: promotion, demotion and their corner cases, checked against the flat model

localparam longint unsigned TEST_FRAMES = 256;
localparam int unsigned PROMOTION_LIMIT = 1500;

class tb_tier_tests extends tb_tests;

  function new(tb_env env);
    super.new(env);
  endfunction

  task run_other(string name);
    case (name)
      "mig_promote_latency": mig_promote_latency();
      "mig_data_random": mig_data_random();
      "mig_dirty_evict_copy": mig_dirty_evict_copy();
      "mig_demote_queued": mig_demote_queued();
      "mig_remap_race": mig_remap_race();
      "mig_quota_burst": mig_quota_burst();
      "mig_wb_stall": mig_wb_stall();
      "mig_copy_error": mig_copy_error();
      "mig_reset": mig_reset();
      "mig_frame_min": mig_frame_min();
      default: super.run_other(name);
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Helpers

  function longint unsigned fresh_page();
    return page_of(fresh_line());
  endfunction

  function line_t page_line(longint unsigned page, int unsigned index);
    return line_t'(page * LINES_PER_PAGE + index);
  endfunction

  function void page_lines(longint unsigned page, int unsigned first, int unsigned count,
                           ref line_t lines[$]);
    for (int unsigned i = first; i < first + count; i++) lines.push_back(page_line(page, i));
  endfunction

  function void preload_page(longint unsigned page);
    for (int i = 0; i < LINES_PER_PAGE; i++) env.preload(page_line(page, i), random_line());
  endfunction

  task tier_config(int unsigned threshold, int unsigned quota, int unsigned tier_ctrl,
                   int unsigned watermark, int unsigned epoch);
    env.set_all_tenants(TREG_HOT_THRESHOLD, threshold);
    env.set_all_tenants(TREG_FRAME_QUOTA, quota);
    env.apb.write(REG_FREE_WATERMARK, watermark);
    env.apb.write(REG_EPOCH_CYCLES, epoch);
    env.apb.write(REG_TIER_CTRL, tier_ctrl);
  endtask

  // Device reads of lines nobody has touched: every one is a fill, so an access below the cache
  task touch(longint unsigned page, int unsigned first, int unsigned count, int unsigned tenant);
    line_t lines[$];
    page_lines(page, first, count, lines);
    env.sweep(lines, tenant);
  endtask

  task read_reg(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] value);
    env.apb.read(addr, value);
  endtask

  task expect_free_frames(int unsigned want, string when);
    logic [APB_DATA_W-1:0] status;
    env.apb.read(REG_ALLOC_STATUS, status);
    tb_log::check(status[ALLOC_REBUILD_DONE] && env.free_frames_of(status) == want, $sformatf(
                  "%s: ALLOC_STATUS %h, want REBUILD_DONE and %0d free frames", when, status, want
                  ));
  endtask

  // PROMOTIONS and DEMOTIONS of every tenant against the commits seen in the HBM model
  task check_migration_counters();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [APB_DATA_W-1:0] promotions;
      logic [APB_DATA_W-1:0] demotions;
      env.read_tenant(t, TREG_PROMOTIONS, promotions);
      env.read_tenant(t, TREG_DEMOTIONS, demotions);
      tb_log::check(promotions == env.ctx.tiers.promotions[t], $sformatf(
                    "tenant %0d PROMOTIONS %0d, commits seen %0d", t, promotions,
                    env.ctx.tiers.promotions[t]));
      tb_log::check(demotions == env.ctx.tiers.demotions[t], $sformatf(
                    "tenant %0d DEMOTIONS %0d, commits seen %0d", t, demotions,
                    env.ctx.tiers.demotions[t]));
    end
  endtask

  // Flushes the page out of the banks and compares its home in memory with the model
  task check_page_home(longint unsigned page);
    env.flush(page_line(page, 0), page_line(page, LINES_PER_PAGE - 1), 0);
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      line_t line = page_line(page, i);
      line_data_t want;
      tb_sparse_mem mem;
      longint unsigned mem_line;
      env.home_of(line, mem, mem_line);
      if (!env.ctx.model.settled_value(line, want)) begin
        tb_log::error($sformatf("line %h has no single settled value to compare", line));
        env.ctx.model.describe_line(line);
      end else begin
        tb_log::check(mem.peek(mem_line) == want, $sformatf(
                      "line %h at its home (%s line %h): memory %h, model %h", line, mem.name,
                      mem_line, mem.peek(mem_line), want));
      end
    end
  endtask

  // Reads the whole page from its home through the block, and checks that it came from there
  task read_page_back(longint unsigned page, int unsigned tenant);
    line_t lines[$];
    int unsigned home_reads[$];
    int unsigned ddr_reads[$];
    env.flush(page_line(page, 0), page_line(page, LINES_PER_PAGE - 1), 0);
    page_lines(page, 0, LINES_PER_PAGE, lines);
    foreach (lines[i]) begin
      tb_sparse_mem mem;
      longint unsigned mem_line;
      env.home_of(lines[i], mem, mem_line);
      home_reads.push_back(mem.reads_of.exists(mem_line) ? mem.reads_of[mem_line] : 0);
      ddr_reads.push_back(env.ctx.ddr.reads_of.exists(lines[i]) ? env.ctx.ddr.reads_of[lines[i]] : 0);
    end
    env.sweep(lines, tenant);
    foreach (lines[i]) begin
      tb_sparse_mem mem;
      longint unsigned mem_line;
      env.home_of(lines[i], mem, mem_line);
      tb_log::check(mem.reads_of.exists(mem_line) && mem.reads_of[mem_line] > home_reads[i],
                    $sformatf("line %h was not read from its home %s line %h", lines[i],
                              mem.name, mem_line));
      if (mem == env.ctx.hbm) begin
        tb_log::check((env.ctx.ddr.reads_of.exists(lines[i]) ? env.ctx.ddr.reads_of[lines[i]] : 0)
                      == ddr_reads[i], $sformatf(
                      "line %h of a page in HBM was read from DDR5", lines[i]));
      end
    end
  endtask

  // Waits for the fault queue to hold something
  task wait_fault(int unsigned limit, output bit seen);
    logic [APB_DATA_W-1:0] count;
    int unsigned waited = 0;
    seen = 0;
    while (waited < limit) begin
      env.apb.read(REG_FAULT_COUNT, count);
      if (count[4:0] != 0) begin
        seen = 1;
        return;
      end
      env.cycles(20);
      waited += 20;
    end
  endtask

  // The fault queue must hold exactly the one fault given
  task expect_one_fault(akm_fault_e kind, int unsigned source, bit with_tenant,
                        int unsigned tenant, bit with_line, line_t line, string when);
    tb_fault_t faults[$];
    env.read_faults(faults);
    tb_log::check(faults.size() == 1, $sformatf(
                  "%s: %0d faults, want one %s", when, faults.size(), kind.name()));
    foreach (faults[i]) begin
      tb_log::check(faults[i].kind == kind && faults[i].source == source
                    && (!with_tenant || faults[i].tenant == tenant)
                    && (!with_line || faults[i].line == line),
                    $sformatf(
                    "%s: fault %s source %0d tenant %0d line %h, want %s source %0d tenant %0d%s",
                    when, faults[i].kind.name(), faults[i].source, faults[i].tenant,
                    faults[i].line, kind.name(), source, tenant,
                    with_line ? $sformatf(" line %h", line) : ""));
    end
  endtask

  function void check_frame_free(longint unsigned frame);
    logic [31:0] entry = env.ctx.tiers.frame_entry(frame);
    tb_log::check(!entry[FRAME_VALID], $sformatf(
                  "frame %h entry %h still valid after the aborted promotion", frame, entry));
  endfunction

  // No access to the frame's lines after it was freed. Accesses issued before
  // the abort may still land between the abort and the free.
  function void check_frame_untouched(longint unsigned frame, cycle_t aborted, string when);
    cycle_t since = env.ctx.tiers.frame_free_at(frame, aborted);
    tb_log::check(since != NEVER, $sformatf("%s: frame %h never freed after the abort", when, frame));
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      longint unsigned line = (frame << LINE_IN_PAGE_W) + i;
      bit late_read = env.ctx.hbm.read_at.exists(line) && env.ctx.hbm.read_at[line] > since;
      bit late_write = env.ctx.hbm.write_at.exists(line) && env.ctx.hbm.write_at[line] > since;
      tb_log::check(!late_read && !late_write, $sformatf(
                    "%s: frame %h line %0d accessed after the frame was freed", when, frame, i
                    ));
    end
  endfunction

  function void watch_page(longint unsigned page);
    for (int i = 0; i < LINES_PER_PAGE; i++) env.ctx.ddr.watched[page_line(page, i)] = 1;
  endfunction

  function void watch_frame(longint unsigned frame);
    for (int i = 0; i < LINES_PER_PAGE; i++) env.ctx.hbm.watched[(frame << LINE_IN_PAGE_W) + i] = 1;
  endfunction

  // Routing of lane accesses to a page being promoted, as far as the memory ports show it. A
  // promotion's copy never reads the frame or writes DDR5, so those accesses come from the lanes.
  function void count_routes(longint unsigned page, longint unsigned frame, cycle_t take_at,
                             cycle_t commit_at);
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      longint unsigned ddr_line = page_line(page, i);
      longint unsigned hbm_line = (frame << LINE_IN_PAGE_W) + i;
      int unsigned to_source = env.ctx.ddr.count_between(1, ddr_line,
                                                         take_at, commit_at);
      int unsigned frame_writes = env.ctx.hbm.count_between(1, hbm_line,
                                                            take_at, commit_at);
      if (env.ctx.hbm.count_between(0, hbm_line, take_at, commit_at) > 0)
        tb_log::count("mig_route_read_destination");
      if (to_source > 0) tb_log::count("mig_route_write_source");
      if (to_source > 0 && frame_writes > 1) tb_log::count("mig_route_write_both");
    end
  endfunction

  // -------------------------------------------------------------------------

  // Promotion latency with 100-cycle memory and idle ports
  task mig_promote_latency();
    int unsigned tenant = 3;
    int unsigned threshold = 16;
    longint unsigned page;
    longint unsigned frame;
    line_t crossing_line;
    cycle_t cross_at;
    cycle_t commit_at;
    cycle_t take_at;
    logic [31:0] entry;
    logic [APB_DATA_W-1:0] value;
    tb_axi_txn txn;
    env.set_memory_latency(100, 100, 100, 1);
    env.start_tiered(RESET_FRAME_FIRST, TEST_FRAMES);
    directed_mode();
    tier_config(threshold, 8, TIER_PROMOTE, 0, 0);
    page = fresh_page();
    preload_page(page);
    expect_free_frames(TEST_FRAMES, "before the first promotion");

    // One access short of the threshold: nothing may happen
    touch(page, 0, threshold - 1, tenant);
    env.cycles(400);
    tb_log::check(env.ctx.tiers.frame_take_at(page, 0, frame) == NEVER
                  && env.ctx.tiers.remap_change_at(page, 0, entry) == NEVER, $sformatf(
                  "page %h promoted after %0d accesses, threshold %0d", page, threshold - 1,
                  threshold));

    // The access that reaches the threshold, timed at its DDR5 read
    crossing_line = page_line(page, threshold - 1);
    txn = env.dev[0].read_line(crossing_line, 1, AXI_USER_W'(tenant));
    env.wait_txn(txn);
    if (!env.ctx.ddr.read_at.exists(crossing_line) || env.ctx.ddr.read_at[crossing_line] < txn.issue)
    begin
      tb_log::error($sformatf("line %h was not filled from DDR5", crossing_line));
      return;
    end
    cross_at = env.ctx.ddr.read_at[crossing_line];
    env.wait_remap_change(page, cross_at, 10000, commit_at, entry);
    if (commit_at == NEVER) begin
      tb_log::error($sformatf("page %h not promoted within 10000 cycles of its threshold", page));
      return;
    end
    take_at = env.ctx.tiers.frame_take_at(page, cross_at, frame);
    $display("mig_promote_latency cycles=%0d (DDR5 read of the threshold access at %0d, frame taken at %0d, remap commit at %0d, device AR at %0d)",
             commit_at - cross_at, cross_at, take_at, commit_at, txn.issue);
    tb_log::check(commit_at - cross_at <= PROMOTION_LIMIT, $sformatf(
                  "promotion took %0d cycles from the threshold to the commit, limit %0d",
                  commit_at - cross_at, PROMOTION_LIMIT));

    // Tables, counters and data, once the commit's own write has its answer
    env.wait_memory_quiet(200);
    frame = entry[FRAME_W-1:0];
    tb_log::check(entry == remap_word(tenant, 0, 1, frame), $sformatf(
                  "remap entry after the promotion %h, want tenant %0d in HBM", entry, tenant));
    tb_log::check(env.ctx.tiers.frame_entry(frame) == frame_word(1, tenant, page), $sformatf(
                  "frame table entry %h of frame %h, want page %h tenant %0d",
                  env.ctx.tiers.frame_entry(frame), frame, page, tenant));
    env.read_tenant(tenant, TREG_PROMOTIONS, value);
    tb_log::check(value == 1, $sformatf("tenant %0d PROMOTIONS %0d after one promotion", tenant,
                                        value));
    expect_free_frames(TEST_FRAMES - 1, "after one promotion");
    check_page_home(page);
    read_page_back(page, tenant);
    check_migration_counters();
    expect_no_faults();
  endtask

  // Random host and device traffic over a few pages that promote and demote all the time
  task mig_data_random();
    int unsigned run_cycles;
    int unsigned frames = 32;
    int unsigned rate = 0;
    cycle_t budget_start;
    longint unsigned base;
    longint unsigned pages[$];
    line_t page_set[8][$];
    line_t all_lines[$];
    tb_fault_t faults[$];
    logic [APB_DATA_W-1:0] status;
    if (!$value$plusargs("CYCLES=%d", run_cycles)) run_cycles = 20000;

    // Eight pages whose lines share bank sets, with two ways per tenant, so lines miss often
    base = (fresh_page() % ((64'd1 << PAGE_W) - 4096)) & ~64'd255;
    for (int k = 0; k < 8; k++) begin
      longint unsigned page = base + 256 * k;
      bit taken[int];
      pages.push_back(page);
      used_groups[page/ENTRIES_PER_TABLE_LINE] = 1;
      while (taken.size() < 12) taken[pick(LINES_PER_PAGE)] = 1;
      foreach (taken[i]) begin
        page_set[k].push_back(page_line(page, i));
        all_lines.push_back(page_line(page, i));
        env.preload(page_line(page, i), random_line());
      end
    end

    foreach (env.dev[p]) begin
      env.dev[p].random_tenant = 0;
      env.dev[p].tenant = p % 2;
    end
    env.start_tiered(RESET_FRAME_FIRST, frames);
    env.set_all_tenants(TREG_WAY_MASK, 32'h3);
    if ($value$plusargs("MIG_RATE=%d", rate)) begin
      env.set_all_tenants(TREG_MIG_RATE, rate);
      env.set_all_tenants(TREG_MIG_DEPTH, 64);
    end
    // A page crosses again only once sweeps have halved its counter below the threshold. Its
    // counter saturates while it is in use, and a sweep of the whole table takes about 4,100
    // cycles, so epochs of 2,048 cycles merge and a page resting for 20,000 cycles is halved
    // only four or five times. A threshold of 4 left every counter above it, so no page crossed
    // in the second round. At 32, three halvings are enough.
    tier_config(32, 2, TIER_PROMOTE | TIER_DEMOTE, frames - 4, 2048);
    budget_start = env.now;

    // Eight phases, each on four of the pages, so that frames of the last phase go cold.
    // Two rounds over the pages, and every page rests two phases between its turns.
    for (int phase = 0; phase < 8; phase++) begin
      env.dev_set.lines.delete();
      for (int k = 0; k < 4; k++) begin
        line_t chosen[$] = page_set[(2*phase+k)%8];
        foreach (chosen[i]) env.dev_set.lines.push_back(chosen[i]);
      end
      env.host_set.lines = env.dev_set.lines;
      env.random_traffic(1);
      env.cycles(run_cycles / 8);
    end

    // Let every operation finish, then check data, tables and counters at rest
    env.drain();
    env.apb.write(REG_TIER_CTRL, 0);
    env.wait_memory_quiet(3000);
    env.sweep(all_lines);
    env.wait_memory_quiet(1000);
    env.ctx.tiers.check_at_rest("end of mig_data_random");
    check_migration_counters();
    env.apb.read(REG_ALLOC_STATUS, status);
    tb_log::check(env.free_frames_of(status) == frames - env.ctx.tiers.frame_of_page.size(),
                  $sformatf("ALLOC_STATUS %h with %0d pages in HBM out of %0d frames", status,
                            env.ctx.tiers.frame_of_page.size(), frames));
    $display("mig_data_random: %0d promotions, %0d demotions, %0d pages in HBM at the end",
             tb_log::seen("mig_promote_commit"), tb_log::seen("mig_demote_commit"),
             env.ctx.tiers.frame_of_page.size());
    require_cover("mig_promote_commit", 12);
    require_cover("mig_demote_commit", 6);

    // With a migration bucket, no tenant moves more than DEPTH + RATE * n / 256 lines
    if (rate != 0) begin
      longint unsigned window = env.now - budget_start;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        longint unsigned moved = 64 * (env.ctx.tiers.promotions[t] + env.ctx.tiers.demotions[t]);
        tb_log::check(moved <= 64 + rate * window / 256, $sformatf(
                      "tenant %0d committed %0d lines of migration in %0d cycles, budget %0d", t,
                      moved, window, 64 + rate * window / 256));
      end
    end
    env.read_faults(faults);
    foreach (faults[i]) begin
      tb_log::check(!(faults[i].kind inside {FLT_COPY_ERR, FLT_FRAME_ERR, FLT_BAD_FRAME,
                                              FLT_WALK_ERR, FLT_FILL_ERR, FLT_WB_ERR}),
                    $sformatf("fault %s source %0d line %h with no error injected",
                              faults[i].kind.name(), faults[i].source, faults[i].line));
    end
  endtask

  // Host dirty write-backs of lines of a page whose copy is running
  task mig_dirty_evict_copy();
    int unsigned tenant = 2;
    env.start_tiered(RESET_FRAME_FIRST, TEST_FRAMES);
    directed_mode();
    tier_config(24, 16, TIER_PROMOTE, 0, 0);
    for (int round = 0; round < 6; round++) begin
      longint unsigned page = fresh_page();
      longint unsigned frame;
      cycle_t take_at;
      cycle_t commit_at;
      logic [31:0] entry;
      tb_host_req evicts[$];
      line_t owned[$];
      preload_page(page);
      watch_page(page);
      page_lines(page, 40, 8, owned);
      foreach (owned[i]) begin
        host_take(owned[i], HREQ_RDOWN);
        env.host.store(owned[i], random_line(), chance(50) ? '1 : random_mask(), env.now);
      end
      touch(page, 0, 24, tenant);
      env.wait_frame_take(page, 0, 5000, take_at, frame);
      if (take_at == NEVER) begin
        tb_log::error($sformatf("round %0d: page %h never got a frame", round, page));
        continue;
      end
      watch_frame(frame);
      env.cycles(60 * round);
      foreach (owned[i]) begin
        evicts.push_back(env.host.request(HREQ_DIRTYEVICT, owned[i], 0, '0, '0, 0));
        env.cycles(8);
      end
      foreach (evicts[i]) env.wait_req(evicts[i]);
      env.wait_remap_change(page, take_at, 10000, commit_at, entry);
      tb_log::check(commit_at != NEVER, $sformatf("round %0d: page %h never committed", round,
                                                  page));
      if (commit_at != NEVER) count_routes(page, frame, take_at, commit_at);
      foreach (evicts[i]) begin
        if (evicts[i].sent >= take_at && evicts[i].sent < commit_at) begin
          tb_log::count("mig_dirty_evict_during_copy");
        end
      end
      foreach (owned[i]) check_line(owned[i], i % NUM_DEV_PORTS);
      check_page_home(page);
      read_page_back(page, tenant);
    end
    require_cover("mig_dirty_evict_during_copy");
    env.ctx.tiers.check_at_rest("end of mig_dirty_evict_copy");
    check_migration_counters();
    expect_no_faults();
  endtask

  // Two candidates of one page; the first promotes it, and the second waits for a frame
  // while the quota hand demotes the page
  task mig_demote_queued();
    env.start_tiered(RESET_FRAME_FIRST, TEST_FRAMES);
    directed_mode();
    tier_config(8, 0, 0, 0, 0);
    for (int round = 0; round < 2; round++) begin
      int unsigned tenant = 5 + round;
      longint unsigned page = fresh_page();
      logic [APB_DATA_W-1:0] dropped_before;
      logic [APB_DATA_W-1:0] dropped_after;
      cycle_t start;
      cycle_t promote_at;
      cycle_t demote_at;
      cycle_t again_at;
      logic [31:0] entry;
      int unsigned fates;
      env.set_tenant(tenant, TREG_FRAME_QUOTA, 1);
      preload_page(page);
      env.apb.read(REG_DROPPED_CANDIDATES, dropped_before);

      // First candidate, then a sweep brings the counter down, then a second candidate
      touch(page, 0, 10, tenant);
      env.apb.write(REG_EPOCH_CYCLES, 1);
      env.cycles(8 * 2048 + 1000);
      env.apb.write(REG_EPOCH_CYCLES, 0);
      touch(page, 10, 12, tenant);
      env.cycles(200);

      start = env.now;
      env.apb.write(REG_TIER_CTRL, TIER_PROMOTE | TIER_DEMOTE);
      env.wait_remap_change(page, start, 10000, promote_at, entry);
      if (promote_at == NEVER || !entry[REMAP_IN_HBM]) begin
        tb_log::error($sformatf("round %0d: page %h not promoted", round, page));
        env.apb.write(REG_TIER_CTRL, 0);
        continue;
      end
      env.wait_remap_change(page, promote_at + 1, 20000, demote_at, entry);
      if (demote_at != NEVER && !entry[REMAP_IN_HBM]) tb_log::count("mig_demote_with_queued_promotion");
      env.cycles(3000);
      env.wait_memory_quiet(500);
      env.apb.write(REG_TIER_CTRL, 0);
      env.wait_memory_quiet(500);

      // The second candidate either promoted the page again or was dropped and counted
      env.apb.read(REG_DROPPED_CANDIDATES, dropped_after);
      again_at = demote_at == NEVER ? NEVER : env.ctx.tiers.remap_change_at(page, demote_at + 1,
                                                                          entry);
      fates = (dropped_after - dropped_before) + (again_at != NEVER ? 1 : 0);
      $display("round %0d: promoted %0d, demoted %0d, promoted again %0d, dropped %0d", round,
               promote_at, demote_at, again_at, dropped_after - dropped_before);
      tb_log::check(fates == 1, $sformatf(
                    "round %0d: second candidate of page %h ended %0d ways (dropped %0d, promoted again %0d)",
                    round, page, fates, dropped_after - dropped_before, again_at != NEVER));
      // A threshold of zero keeps the read-back from queueing a candidate for the next round
      env.set_tenant(tenant, TREG_HOT_THRESHOLD, 0);
      read_page_back(page, tenant);
      env.ctx.tiers.check_at_rest($sformatf("round %0d", round));
    end
    require_cover("mig_demote_with_queued_promotion");
    check_migration_counters();
    expect_no_faults();
  endtask

  // Table walks of a page around its commit, with the translation pushed out of the remap cache
  task mig_remap_race();
    int unsigned tenant = 1;
    int unsigned near = 0;
    env.start_tiered(RESET_FRAME_FIRST, TEST_FRAMES);
    directed_mode();
    tier_config(16, 16, TIER_PROMOTE, 0, 0);
    for (int round = 0; round < 4; round++) begin
      longint unsigned page = fresh_page();
      longint unsigned table_line = env.ctx.tiers.remap_line(page);
      longint unsigned frame;
      cycle_t take_at;
      cycle_t commit_at = NEVER;
      logic [31:0] entry;
      int unsigned next_line = 16;
      cycle_t walks[$];
      line_t crowd[$];
      preload_page(page);
      watch_page(page);
      env.ctx.hbm.watched[table_line] = 1;
      env.ctx.hbm.watched_reads.delete(table_line);

      // Pages that share the low 13 bits of the page number land in the same remap set
      for (int k = 1; k <= 24; k++) begin
        longint unsigned other = (page + (64'd1 << 13) * k) % (64'd1 << PAGE_W);
        for (int j = 0; j < 4; j++) crowd.push_back(page_line(other, 4 * round + j));
      end

      touch(page, 0, 16, tenant);
      env.wait_frame_take(page, 0, 5000, take_at, frame);
      if (take_at == NEVER) begin
        tb_log::error($sformatf("round %0d: page %h never got a frame", round, page));
        continue;
      end
      watch_frame(frame);
      env.cycles(100 * round);

      // Crowd the remap set, then keep touching new lines of the page until after the commit
      fork
        env.sweep(crowd);
        begin
          int unsigned after = 0;
          while (after < 300 && next_line < LINES_PER_PAGE) begin
            line_t line = page_line(page, next_line);
            if (next_line % 2 == 0) begin
              void'(env.dev[next_line%NUM_DEV_PORTS].read_line(line, 4, AXI_USER_W'(tenant)));
            end else begin
              void'(env.dev[next_line%NUM_DEV_PORTS].write_line(line, random_line(),
                                                                 random_mask(), 4,
                                                                 AXI_USER_W'(tenant)));
            end
            next_line++;
            env.cycles(25);
            if (commit_at == NEVER) commit_at = env.ctx.tiers.remap_change_at(page, take_at, entry);
            if (commit_at != NEVER) after += 25;
          end
        end
      join
      env.drain();
      env.wait_remap_change(page, take_at, 10000, commit_at, entry);
      tb_log::check(commit_at != NEVER, $sformatf("round %0d: page %h never committed", round,
                                                  page));
      if (commit_at != NEVER) count_routes(page, frame, take_at, commit_at);
      if (env.ctx.hbm.watched_reads.exists(table_line)) walks = env.ctx.hbm.watched_reads[table_line];
      foreach (walks[i]) begin
        cycle_t at = walks[i];
        if (commit_at != NEVER && at > take_at && at + 150 >= commit_at && at <= commit_at + 150)
        begin
          near++;
          tb_log::count("mig_walk_near_commit");
        end
      end
      check_page_home(page);
      read_page_back(page, tenant);
    end
    $display("mig_remap_race: %0d table reads of a page within 150 cycles of its commit", near);
    require_cover("mig_walk_near_commit");
    env.ctx.tiers.check_at_rest("end of mig_remap_race");
    check_migration_counters();
    expect_no_faults();
  endtask

  // A tenant runs out of frames in the middle of a burst of promotions
  task mig_quota_burst();
    int unsigned burster = 4;
    int unsigned keeper = 7;
    int unsigned other = 9;
    longint unsigned kept_pages[$];
    longint unsigned burst_pages[$];
    line_t lines[$];
    logic [APB_DATA_W-1:0] dropped;
    logic [APB_DATA_W-1:0] untracked;
    int unsigned waited = 0;

    // Frames of two other tenants, placed by software before the reset
    for (int i = 0; i < 4; i++) begin
      longint unsigned page = fresh_page();
      preload_page(page);
      env.ctx.tiers.place_page(page, RESET_FRAME_FIRST + 200 + i, i < 2 ? keeper : other, 0,
                               env.ctx.ddr);
      kept_pages.push_back(page);
    end
    env.start_tiered(RESET_FRAME_FIRST, TEST_FRAMES);
    directed_mode();
    expect_free_frames(TEST_FRAMES - 4, "after the rebuild with four frames held");
    tier_config(4, 0, 0, 0, 0);
    env.set_tenant(burster, TREG_FRAME_QUOTA, 3);
    env.set_tenant(keeper, TREG_FRAME_QUOTA, 2);
    env.set_tenant(keeper, TREG_FRAME_MIN, 2);
    env.set_tenant(other, TREG_FRAME_QUOTA, 2);

    // Eight pages cross while promotion is off: four wait, four find the tenant's places full
    for (int i = 0; i < 8; i++) begin
      longint unsigned page = fresh_page();
      preload_page(page);
      burst_pages.push_back(page);
      // Five fills: one spare for a lost update, and a dropped page (counter back to 2) stays under
      page_lines(page, 0, 5, lines);
    end
    env.sweep(lines, burster);
    env.cycles(300);
    env.apb.read(REG_DROPPED_CANDIDATES, dropped);
    env.apb.read(REG_UNTRACKED, untracked);
    $display("mig_quota_burst: %0d candidates dropped, %0d updates untracked", dropped, untracked);
    if (untracked == 0) begin
      tb_log::check(dropped == 4, $sformatf(
                    "DROPPED_CANDIDATES %0d after eight candidates for four places", dropped));
    end else begin
      tb_log::check(dropped <= 4, $sformatf(
                    "DROPPED_CANDIDATES %0d after at most eight candidates for four places", dropped
                    ));
    end

    // Three promote, the fourth waits for the hand to demote one of the tenant's own frames
    env.apb.write(REG_TIER_CTRL, TIER_PROMOTE | TIER_DEMOTE);
    while (env.ctx.tiers.promotions[burster] < 4 && waited < 30000) begin
      env.cycles(100);
      waited += 100;
    end
    env.wait_memory_quiet(1000);
    env.apb.write(REG_TIER_CTRL, 0);
    tb_log::check(env.ctx.tiers.promotions[burster] == 4 && env.ctx.tiers.demotions[burster] == 1,
                  $sformatf("tenant %0d: %0d promotions and %0d demotions, want 4 and 1", burster,
                            env.ctx.tiers.promotions[burster], env.ctx.tiers.demotions[burster]));
    if (env.ctx.tiers.demotions[burster] > 0) tb_log::count("mig_quota_hand_demotion");
    tb_log::check(env.ctx.tiers.frames_held(burster) == 3, $sformatf(
                  "tenant %0d holds %0d frames, quota 3", burster,
                  env.ctx.tiers.frames_held(burster)));
    tb_log::check(env.ctx.tiers.frames_held(keeper) == 2 && env.ctx.tiers.frames_held(other) == 2,
                  $sformatf("other tenants hold %0d and %0d frames, want 2 and 2",
                            env.ctx.tiers.frames_held(keeper), env.ctx.tiers.frames_held(other)));
    foreach (kept_pages[i]) begin
      tb_log::check(env.ctx.tiers.remap_entry(kept_pages[i]) == remap_word(
                    i < 2 ? keeper : other, 0, 1, RESET_FRAME_FIRST + 200 + i), $sformatf(
                    "remap entry of another tenant's page %h is %h", kept_pages[i],
                    env.ctx.tiers.remap_entry(kept_pages[i])));
    end
    env.apb.read(REG_DROPPED_CANDIDATES, untracked);
    tb_log::check(untracked == dropped, $sformatf(
                  "DROPPED_CANDIDATES rose from %0d to %0d while the quota hand found a victim",
                  dropped, untracked));
    expect_free_frames(TEST_FRAMES - 7, "with seven frames held");
    env.ctx.tiers.check_at_rest("end of mig_quota_burst");
    check_migration_counters();
    env.sweep(lines, burster);
    foreach (kept_pages[i]) touch(kept_pages[i], 0, LINES_PER_PAGE, i < 2 ? keeper : other);
    foreach (burst_pages[i]) check_page_home(burst_pages[i]);
    expect_no_faults();
  endtask

  // A tenant keeps its reserved frames while another one takes every other frame
  task mig_frame_min();
    int unsigned frames = 8;
    int unsigned reserved = 10;
    int unsigned greedy = 11;
    longint unsigned greedy_pages[$];
    longint unsigned reserved_pages[$];
    line_t lines[$];
    int unsigned waited = 0;
    env.start_tiered(RESET_FRAME_FIRST, frames);
    directed_mode();
    tier_config(4, 0, TIER_PROMOTE, 0, 0);
    env.set_tenant(reserved, TREG_FRAME_QUOTA, 8);
    env.set_tenant(reserved, TREG_FRAME_MIN, 4);
    env.set_tenant(greedy, TREG_FRAME_QUOTA, 8);

    // Six hot pages of the greedy tenant find only the four unreserved frames
    for (int i = 0; i < 6; i++) begin
      greedy_pages.push_back(fresh_page());
      preload_page(greedy_pages[i]);
      page_lines(greedy_pages[i], 0, 5, lines);
    end
    env.sweep(lines, greedy);
    while (env.ctx.tiers.promotions[greedy] < 4 && waited < 20000) begin
      env.cycles(100);
      waited += 100;
    end
    env.cycles(2000);
    env.wait_memory_quiet(500);
    tb_log::check(env.ctx.tiers.frames_held(greedy) == 4, $sformatf(
                  "tenant %0d holds %0d frames with 4 of 8 reserved for another tenant", greedy,
                  env.ctx.tiers.frames_held(greedy)));
    expect_free_frames(frames - 4, "with the unreserved frames taken");

    // The reserved tenant still gets all four of its frames
    lines.delete();
    for (int i = 0; i < 4; i++) begin
      reserved_pages.push_back(fresh_page());
      preload_page(reserved_pages[i]);
      page_lines(reserved_pages[i], 0, 5, lines);
    end
    env.sweep(lines, reserved);
    waited = 0;
    while (env.ctx.tiers.promotions[reserved] < 4 && waited < 20000) begin
      env.cycles(100);
      waited += 100;
    end
    env.cycles(1000);
    env.wait_memory_quiet(500);
    env.apb.write(REG_TIER_CTRL, 0);
    tb_log::check(env.ctx.tiers.frames_held(reserved) == 4, $sformatf(
                  "tenant %0d holds %0d frames, its minimum is 4", reserved,
                  env.ctx.tiers.frames_held(reserved)));
    tb_log::check(env.ctx.tiers.frames_held(greedy) == 4, $sformatf(
                  "tenant %0d holds %0d frames after the other tenant took its minimum", greedy,
                  env.ctx.tiers.frames_held(greedy)));
    expect_free_frames(0, "with every frame held");
    env.ctx.tiers.check_at_rest("end of mig_frame_min");
    check_migration_counters();
    foreach (greedy_pages[i]) check_page_home(greedy_pages[i]);
    foreach (reserved_pages[i]) read_page_back(reserved_pages[i], reserved);
    expect_no_faults();
  endtask

  // A write-back held behind a busy DDR5 port when the copy of its page starts
  task mig_wb_stall();
    int unsigned tenant = 2;
    longint unsigned page;
    longint unsigned frame;
    line_t dirty[$];
    tb_axi_txn txns[$];
    cycle_t take_at;
    cycle_t commit_at;
    logic [31:0] entry;
    logic [APB_DATA_W-1:0] status;
    bit held_at_start = 0;
    int unsigned waited = 0;
    env.start_tiered(RESET_FRAME_FIRST, TEST_FRAMES);
    directed_mode();
    tier_config(16, 4, 0, 0, 0);
    page = fresh_page();
    preload_page(page);

    // Dirty lines in the bank, and a candidate waiting
    page_lines(page, 32, 8, dirty);
    foreach (dirty[i]) begin
      txns.push_back(env.dev[i%NUM_DEV_PORTS].write_line(dirty[i], random_line(), '1, 2,
                                                          AXI_USER_W'(tenant)));
    end
    foreach (txns[i]) env.wait_txn(txns[i]);
    touch(page, 0, 16, tenant);

    // Write-backs stuck at the DDR5 ports, then the copy starts
    foreach (env.ddr[p]) env.ddr[p].hold_writes = 1;
    env.apb.write(REG_FLUSH_LO, dirty[0]);
    env.apb.write(REG_FLUSH_HI, dirty[dirty.size()-1]);
    env.apb.write(REG_FLUSH_CMD, 32'h1);
    env.cycles(200);
    env.apb.write(REG_TIER_CTRL, TIER_PROMOTE);
    env.wait_frame_take(page, 0, 5000, take_at, frame);
    foreach (env.ddr[p]) begin
      foreach (env.ddr[p].held_aw_since[line]) begin
        if (take_at != NEVER && page_of(line_t'(line)) == page
            && env.ddr[p].held_aw_since[line] <= take_at) begin
          held_at_start = 1;
        end
      end
    end
    if (held_at_start) tb_log::count("mig_copy_start_with_wb_held");
    env.cycles(500);
    foreach (env.ddr[p]) env.ddr[p].hold_writes = 0;

    do begin
      env.cycles(20);
      waited += 20;
      env.apb.read(REG_STATUS, status);
    end while (status[STATUS_FLUSH_BUSY] && waited < 20000);
    tb_log::check(!status[STATUS_FLUSH_BUSY], "flush still busy after the DDR5 ports were freed");
    env.apb.write(REG_INT_STATUS, 32'h1 << INT_FLUSH_DONE);
    env.wait_remap_change(page, 0, 10000, commit_at, entry);
    tb_log::check(commit_at != NEVER && entry[REMAP_IN_HBM], $sformatf(
                  "page %h not promoted (remap entry %h)", page, entry));
    require_cover("mig_copy_start_with_wb_held");
    check_page_home(page);
    read_page_back(page, tenant);
    env.ctx.tiers.check_at_rest("end of mig_wb_stall");
    check_migration_counters();
    expect_no_faults();
  endtask

  // Memory errors on copy reads and writes, the remap entry and the frame table
  task mig_copy_error();
    int unsigned tenant = 6;
    longint unsigned pages[$];
    logic [31:0] entry;
    logic [APB_DATA_W-1:0] value;
    env.start_tiered(RESET_FRAME_FIRST, TEST_FRAMES);
    directed_mode();
    tier_config(16, 16, TIER_PROMOTE, 0, 0);
    for (int i = 0; i < 6; i++) begin
      pages.push_back(fresh_page());
      preload_page(pages[i]);
    end

    // Copy read error
    begin
      longint unsigned frame;
      cycle_t take_at;
      line_t bad = page_line(pages[0], LINES_PER_PAGE - 1);
      cycle_t seen_at;
      bit seen;
      env.ctx.ddr.read_error[bad] = 1;
      touch(pages[0], 0, 16, tenant);
      env.wait_frame_take(pages[0], 0, 5000, take_at, frame);
      wait_fault(5000, seen);
      seen_at = env.now;
      tb_log::check(seen, "no fault after a copy read error");
      env.ctx.ddr.read_error.delete(bad);
      expect_one_fault(FLT_COPY_ERR, FSRC_MIG, 1, tenant, 1, page_line(pages[0], 0), "copy read error");
      env.wait_memory_quiet(1000);
      if (take_at != NEVER) begin
        check_frame_untouched(frame, seen_at, "copy read error");
        check_frame_free(frame);
      end
      if (seen) tb_log::count("mig_abort_copy_read");
    end

    // Copy write error
    begin
      longint unsigned frame;
      cycle_t take_at;
      cycle_t seen_at;
      bit seen;
      touch(pages[1], 0, 16, tenant);
      env.wait_frame_take(pages[1], 0, 5000, take_at, frame);
      if (take_at == NEVER) begin
        tb_log::error($sformatf("page %h never got a frame", pages[1]));
      end else begin
        for (int i = 0; i < LINES_PER_PAGE; i++) env.ctx.hbm.write_error[(frame << 6) + i] = 1;
        wait_fault(5000, seen);
        seen_at = env.now;
        tb_log::check(seen, "no fault after a copy write error");
        expect_one_fault(FLT_COPY_ERR, FSRC_MIG, 1, tenant, 1, page_line(pages[1], 0),
                         "copy write error");
        env.wait_memory_quiet(1000);
        check_frame_untouched(frame, seen_at, "copy write error");
        for (int i = 0; i < LINES_PER_PAGE; i++) env.ctx.hbm.write_error.delete((frame << 6) + i);
        check_frame_free(frame);
      end
      if (seen) tb_log::count("mig_abort_copy_write");
    end

    // Remap entry read error when the candidate starts
    begin
      longint unsigned frame;
      longint unsigned table_line = env.ctx.tiers.remap_line(pages[2]);
      bit seen;
      env.apb.write(REG_TIER_CTRL, 0);
      touch(pages[2], 0, 16, tenant);
      env.ctx.hbm.read_error[table_line] = 1;
      env.apb.write(REG_TIER_CTRL, TIER_PROMOTE);
      wait_fault(5000, seen);
      tb_log::check(seen, "no fault after a remap entry read error");
      env.ctx.hbm.read_error.delete(table_line);
      expect_one_fault(FLT_COPY_ERR, FSRC_MIG, 1, tenant, 1, page_line(pages[2], 0),
                       "remap entry read error");
      tb_log::check(env.ctx.tiers.frame_take_at(pages[2], 0, frame) == NEVER, $sformatf(
                    "page %h got a frame after its remap entry read failed", pages[2]));
      if (seen) tb_log::count("mig_abort_remap_read");
    end

    // Remap entry write error at the commit
    begin
      longint unsigned frame;
      longint unsigned table_line = env.ctx.tiers.remap_line(pages[3]);
      cycle_t take_at;
      bit seen;
      touch(pages[3], 0, 16, tenant);
      env.wait_frame_take(pages[3], 0, 5000, take_at, frame);
      env.ctx.hbm.write_error[table_line] = 1;
      wait_fault(8000, seen);
      tb_log::check(seen, "no fault after a remap entry write error");
      expect_one_fault(FLT_COPY_ERR, FSRC_MIG, 1, tenant, 1, page_line(pages[3], 0),
                       "remap entry write error");
      env.wait_memory_quiet(1000);
      env.ctx.hbm.write_error.delete(table_line);
      if (take_at != NEVER) check_frame_free(frame);
      if (seen) tb_log::count("mig_abort_remap_write");
    end

    // Frame table write error: the frame stays out of use
    begin
      longint unsigned frame;
      bit seen;
      env.apb.write(REG_TIER_CTRL, 0);
      touch(pages[4], 0, 16, tenant);
      for (longint unsigned f = RESET_FRAME_FIRST; f < RESET_FRAME_FIRST + TEST_FRAMES; f += 16) begin
        env.ctx.hbm.write_error[env.ctx.tiers.frame_table_line(f)] = 1;
      end
      env.apb.write(REG_TIER_CTRL, TIER_PROMOTE);
      wait_fault(5000, seen);
      tb_log::check(seen, "no fault after a frame table write error");
      expect_one_fault(FLT_FRAME_ERR, FSRC_FRAME, 0, 0, 0, '0, "frame table write error");
      env.wait_memory_quiet(1000);
      for (longint unsigned f = RESET_FRAME_FIRST; f < RESET_FRAME_FIRST + TEST_FRAMES; f += 16) begin
        env.ctx.hbm.write_error.delete(env.ctx.tiers.frame_table_line(f));
      end
      tb_log::check(env.ctx.tiers.remap_entry(pages[4]) == 0, $sformatf(
                    "page %h moved after its frame table write failed", pages[4]));
      expect_free_frames(TEST_FRAMES - 1, "with one frame out of use");
      if (seen) tb_log::count("mig_abort_frame_table");
    end

    // Every page stayed in DDR5 with exact data, and a clean promotion still works
    for (int i = 0; i < 5; i++) begin
      entry = env.ctx.tiers.remap_entry(pages[i]);
      tb_log::check(!entry[REMAP_IN_HBM], $sformatf(
                    "page %h in HBM after its promotion failed (entry %h)", pages[i], entry));
      check_page_home(pages[i]);
    end
    begin
      cycle_t commit_at;
      cycle_t since = env.now;
      touch(pages[5], 0, 16, tenant);
      env.wait_remap_change(pages[5], since, 10000, commit_at, entry);
      tb_log::check(commit_at != NEVER && entry[REMAP_IN_HBM], $sformatf(
                    "page %h not promoted after the errors", pages[5]));
      read_page_back(pages[5], tenant);
    end
    env.read_tenant(tenant, TREG_PROMOTIONS, value);
    tb_log::check(value == env.ctx.tiers.promotions[tenant], $sformatf(
                  "PROMOTIONS %0d, commits seen %0d", value, env.ctx.tiers.promotions[tenant]));
    env.ctx.tiers.check_at_rest("end of mig_copy_error");
    expect_no_faults();
  endtask

  // Reset in the middle of a promotion and of a demotion, then the rebuild and more migrations
  task reset_now(line_t first_reads[$]);
    cycle_t enable_edge;
    foreach (env.dev[p]) env.dev[p].valid_percent = 100;
    env.sys.rst_n <= 1'b0;
    env.cycles(10);
    env.sys.rst_n <= 1'b1;
    env.cycles(1);
    foreach (env.dev[p]) begin
      env.dev[p].first_ar_accept = NEVER;
      void'(env.dev[p].read_line(first_reads[p], 6, 0));
    end
    env.set_frames(RESET_FRAME_FIRST, TEST_FRAMES);
    env.wait_traffic(5000);
    enable_edge = env.ctx.ready_edge[0] > env.ctx.ready_edge[1] ? env.ctx.ready_edge[0] :
                  env.ctx.ready_edge[1];
    env.cycles(20);
    foreach (env.dev[p]) begin
      tb_log::check(
          env.dev[p].first_ar_accept != NEVER && env.dev[p].first_ar_accept <= enable_edge + 3,
          $sformatf("port %0d: first AR taken at %0d, traffic enabled at %0d", p,
                    env.dev[p].first_ar_accept, enable_edge));
    end
    env.wait_rebuild();
    env.drain();
  endtask

  task mig_reset();
    int unsigned tenant = 2;
    longint unsigned pages[$];
    line_t first_reads[$];
    int unsigned in_hbm;
    env.start_tiered(RESET_FRAME_FIRST, TEST_FRAMES);
    directed_mode();
    tier_config(16, 8, TIER_PROMOTE | TIER_DEMOTE, 0, 0);
    for (int i = 0; i < 4; i++) begin
      pages.push_back(fresh_page());
      preload_page(pages[i]);
    end

    // Reset while the first page is being copied
    begin
      longint unsigned frame;
      cycle_t take_at;
      logic [31:0] entry;
      touch(pages[0], 0, 16, tenant);
      env.wait_frame_take(pages[0], 0, 5000, take_at, frame);
      if (take_at == NEVER) begin
        tb_log::error($sformatf("page %h never got a frame", pages[0]));
      end else begin
        env.cycles(200);
        if (env.ctx.tiers.remap_change_at(pages[0], 0, entry) == NEVER) begin
          tb_log::count("mig_reset_in_promotion");
        end
        first_reads.delete();
        for (int p = 0; p < NUM_DEV_PORTS; p++) first_reads.push_back(page_line(pages[0], 20 + p));
        reset_now(first_reads);
        entry = env.ctx.tiers.remap_entry(pages[0]);
        if (entry[REMAP_IN_HBM]) begin
          tb_log::check(env.ctx.tiers.frame_entry(frame) == frame_word(1, tenant, pages[0]),
                        $sformatf("frame %h entry %h after a reset past the commit", frame,
                                  env.ctx.tiers.frame_entry(frame)));
        end else begin
          logic [31:0] orphan = env.ctx.tiers.frame_entry(frame);
          tb_log::check(!orphan[FRAME_VALID], $sformatf(
                        "orphan frame %h entry %h kept by the rebuild", frame, orphan));
        end
        expect_free_frames(TEST_FRAMES - (entry[REMAP_IN_HBM] ? 1 : 0), "after the first reset");
        env.ctx.tiers.check_at_rest("after a reset in a promotion");
      end
    end

    // Promote the second page, then reset in the middle of its demotion
    begin
      cycle_t since;
      cycle_t commit_at;
      cycle_t demote_seen = NEVER;
      logic [31:0] entry;
      int unsigned waited = 0;
      tier_config(16, 8, TIER_PROMOTE | TIER_DEMOTE, 0, 0);
      since = env.now;
      touch(pages[1], 0, 16, tenant);
      env.wait_remap_change(pages[1], since, 10000, commit_at, entry);
      if (commit_at == NEVER) begin
        tb_log::error($sformatf("page %h not promoted", pages[1]));
      end else begin
        env.apb.write(REG_FREE_WATERMARK, TEST_FRAMES);
        while (demote_seen == NEVER && waited < 20000) begin
          env.cycles(1);
          waited++;
          for (int i = 0; i < LINES_PER_PAGE; i++) begin
            line_t line = page_line(pages[1], i);
            if (env.ctx.ddr.write_at.exists(line) && env.ctx.ddr.write_at[line] > commit_at) begin
              demote_seen = env.now;
            end
          end
        end
        tb_log::check(demote_seen != NEVER, $sformatf("page %h never demoted", pages[1]));
        if (demote_seen != NEVER) begin
          env.cycles(40);
          if (env.ctx.tiers.remap_change_at(pages[1], commit_at + 1, entry) == NEVER) begin
            tb_log::count("mig_reset_in_demotion");
          end
          first_reads.delete();
          for (int p = 0; p < NUM_DEV_PORTS; p++) first_reads.push_back(page_line(pages[1], 20 + p));
          reset_now(first_reads);
          in_hbm = 0;
          foreach (pages[i]) begin
            logic [31:0] now_entry = env.ctx.tiers.remap_entry(pages[i]);
            if (now_entry[REMAP_IN_HBM]) in_hbm++;
          end
          expect_free_frames(TEST_FRAMES - in_hbm, "after the second reset");
          env.ctx.tiers.check_at_rest("after a reset in a demotion");
        end
      end
    end

    // Migrations go on with exact data
    begin
      cycle_t since;
      cycle_t commit_at;
      logic [31:0] entry;
      tier_config(16, 8, TIER_PROMOTE, 0, 0);
      since = env.now;
      touch(pages[2], 0, 16, tenant);
      env.wait_remap_change(pages[2], since, 10000, commit_at, entry);
      tb_log::check(commit_at != NEVER && entry[REMAP_IN_HBM], $sformatf(
                    "page %h not promoted after the resets", pages[2]));
    end
    env.apb.write(REG_TIER_CTRL, 0);
    env.wait_memory_quiet(500);
    foreach (pages[i]) read_page_back(pages[i], tenant);
    env.ctx.tiers.check_at_rest("end of mig_reset");
    require_cover("mig_reset_in_promotion");
    require_cover("mig_reset_in_demotion");
    expect_no_faults();
  endtask
endclass
