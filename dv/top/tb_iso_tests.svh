// Tenant targets: isolation of a victim tenant and migration bandwidth per tenant

localparam logic [APB_ADDR_W-1:0] ISO_TREG_MSHR_MIN = 16'h04;
localparam logic [APB_ADDR_W-1:0] ISO_TREG_MSHR_MAX = 16'h08;
localparam logic [APB_ADDR_W-1:0] ISO_TREG_HITS = 16'h10;
localparam logic [APB_ADDR_W-1:0] ISO_TREG_MISSES = 16'h14;
localparam logic [APB_ADDR_W-1:0] ISO_TREG_INGRESS_RATE = 16'h30;
localparam logic [APB_ADDR_W-1:0] ISO_TREG_INGRESS_DEPTH = 16'h34;

// Isolation target
localparam real ISO_HIT_RATE_KEPT = 0.95;
localparam real ISO_MISS_LATENCY_RISE = 1.15;

// Migration bandwidth target
localparam real MIG_BUDGET_TOLERANCE = 0.05;
localparam longint unsigned MIG_WINDOW = 200000;
localparam longint unsigned STREAM_PAGES = 65536;

// Victim reads seen in one phase
class tb_iso_phase;
  string name;
  cycle_t first;
  cycle_t last;
  longint unsigned reads;
  longint unsigned writes;
  longint unsigned latency_sum;
  longint unsigned slow_reads;
  longint unsigned slow_sum;
  longint unsigned accept_sum;
  longint unsigned hits;
  longint unsigned misses;
  longint unsigned ddr_reads;
  longint unsigned ddr_writes;
  longint unsigned hbm_reads;
  longint unsigned victim_walks;

  function new(string name);
    this.name = name;
  endfunction

  function void add_read(longint unsigned latency, longint unsigned from_accept,
                         int unsigned slow_limit);
    reads++;
    latency_sum += latency;
    accept_sum += from_accept;
    if (latency > slow_limit) begin
      slow_reads++;
      slow_sum += latency;
    end
  endfunction

  function real hit_rate();
    return hits + misses == 0 ? 0.0 : real'(hits) / real'(hits + misses);
  endfunction

  function real mean_latency();
    return reads == 0 ? 0.0 : real'(latency_sum) / real'(reads);
  endfunction

  function real mean_miss_latency();
    return slow_reads == 0 ? 0.0 : real'(slow_sum) / real'(slow_reads);
  endfunction

  function real mean_fast_latency();
    return reads == slow_reads ? 0.0 : real'(latency_sum - slow_sum) / real'(reads - slow_reads);
  endfunction

  function void show();
    $display(
        "iso_victim %s: cycles %0d..%0d, HITS %0d MISSES %0d, hit_rate=%0.4f, reads %0d, writes %0d, mean read latency %0.1f (from AR accept %0.1f), fast reads %0d with mean latency %0.1f, slow reads %0d, mean_miss_latency=%0.1f, DDR5 reads %0d writes %0d, HBM reads %0d, reads of the victim's remap table lines %0d",
        name, first, last, hits, misses, hit_rate(), reads, writes, mean_latency(),
        reads == 0 ? 0.0 : real'(accept_sum) / real'(reads), reads - slow_reads,
        mean_fast_latency(), slow_reads, mean_miss_latency(), ddr_reads, ddr_writes, hbm_reads,
        victim_walks);
  endfunction
endclass

class tb_iso_tests extends tb_flip_tests;
  // Victim driver state
  int unsigned victim_port;
  int unsigned victim_tenant;
  int unsigned victim_reads_max;
  int unsigned victim_write_percent;
  int unsigned slow_limit;
  line_t victim_lines[$];
  tb_axi_txn victim_open[$];
  cycle_t victim_queued[longint];
  tb_iso_phase victim_phase_of[longint];
  tb_iso_phase victim_phase;
  bit victim_stop;
  bit victim_id_busy[int];

  // Page streams of the bandwidth test run until this is set
  bit stream_stop;

  function new(tb_env env);
    super.new(env);
  endfunction

  task run_other(string name);
    case (name)
      "iso_victim": iso_victim(256);
      "mig_bandwidth": mig_bandwidth();
      "mig_table_line": mig_table_line();
      default: super.run_other(name);
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Isolation

  // Read counters of one tenant
  task read_hits(int unsigned tenant, output longint unsigned hits, output longint unsigned misses);
    logic [APB_DATA_W-1:0] value;
    env.read_tenant(tenant, ISO_TREG_HITS, value);
    hits = value;
    env.read_tenant(tenant, ISO_TREG_MISSES, value);
    misses = value;
  endtask

  // One cycle of the victim: retire finished accesses into the phase, then keep its reads going
  function void victim_step();
    tb_axi_master port = env.dev[victim_port];
    int unsigned  reads_open = 0;
    int unsigned  writes_open = 0;
    for (int i = victim_open.size() - 1; i >= 0; i--) begin
      tb_axi_txn txn = victim_open[i];
      if (!txn.done) begin
        if (txn.write) writes_open++;
        else reads_open++;
        continue;
      end
      // An access counts in the phase it was queued in
      if (victim_phase_of[txn.uid] != null) begin
        tb_iso_phase phase = victim_phase_of[txn.uid];
        if (txn.write) begin
          phase.writes++;
        end else begin
          phase.add_read(txn.finish - victim_queued[txn.uid], txn.finish - txn.issue, slow_limit);
          victim_read_seen(phase, txn, txn.finish - victim_queued[txn.uid]);
        end
      end
      victim_queued.delete(txn.uid);
      victim_phase_of.delete(txn.uid);
      victim_id_busy.delete(int'(txn.id));
      victim_open.delete(i);
    end
    if (victim_stop) return;

    // Reads keep a fixed number open, each on its own ID so that no hit waits for an older miss
    // in ID order; writes are a few percent on top
    while (reads_open < victim_reads_max) begin
      line_t line = victim_lines[pick(victim_lines.size())];
      tb_axi_txn txn;
      int id = 0;
      if (chance(victim_write_percent) && writes_open < 4) begin
        id = victim_reads_max;
        while (victim_id_busy.exists(id)) id++;
        txn = port.write_line(line, random_line(), '1, AXI_ID_W'(id), AXI_USER_W'(victim_tenant));
        writes_open++;
      end else begin
        while (victim_id_busy.exists(id)) id++;
        txn = port.read_line(line, AXI_ID_W'(id), AXI_USER_W'(victim_tenant));
        reads_open++;
      end
      victim_id_busy[id] = 1;
      victim_queued[txn.uid] = env.now;
      victim_phase_of[txn.uid] = victim_phase;
      victim_open.push_back(txn);
    end
  endfunction

  task victim_run();
    while (!victim_stop || victim_open.size() > 0) begin
      @(posedge env.sys.clk);
      victim_step();
    end
  endtask

  // Reads of the remap table lines that hold the victim's entries, as the HBM model counts them
  function longint unsigned victim_table_reads();
    bit seen[longint unsigned];
    longint unsigned total = 0;
    foreach (victim_lines[i]) begin
      longint unsigned table_line = env.ctx.tiers.remap_line(page_of(victim_lines[i]));
      if (seen.exists(table_line)) continue;
      seen[table_line] = 1;
      if (env.ctx.hbm.reads_of.exists(table_line)) total += env.ctx.hbm.reads_of[table_line];
    end
    return total;
  endfunction

  // A measured phase of the victim, with the tenant counters read around it
  task victim_measure(tb_iso_phase phase, int unsigned length);
    longint unsigned hits_before;
    longint unsigned misses_before;
    longint unsigned hits_after;
    longint unsigned misses_after;
    longint unsigned ddr_reads = 0;
    longint unsigned ddr_writes = 0;
    longint unsigned hbm_reads = 0;
    longint unsigned walks = victim_table_reads();
    foreach (env.ddr[p]) begin
      ddr_reads -= env.ddr[p].reads;
      ddr_writes -= env.ddr[p].writes;
    end
    foreach (env.hbm[p]) hbm_reads -= env.hbm[p].reads;
    read_hits(victim_tenant, hits_before, misses_before);
    $display("iso_victim: %s phase from cycle %0d", phase.name, env.now);
    phase.first  = env.now;
    victim_phase = phase;
    env.cycles(length);
    victim_phase = null;
    phase.last   = env.now;
    foreach (env.ddr[p]) begin
      ddr_reads += env.ddr[p].reads;
      ddr_writes += env.ddr[p].writes;
    end
    foreach (env.hbm[p]) hbm_reads += env.hbm[p].reads;
    phase.ddr_reads = ddr_reads;
    phase.ddr_writes = ddr_writes;
    phase.hbm_reads = hbm_reads;
    phase.victim_walks = victim_table_reads() - walks;
    read_hits(victim_tenant, hits_after, misses_after);
    phase.hits   = hits_after - hits_before;
    phase.misses = misses_after - misses_before;
  endtask

  // Variants of the isolation test change these; the defaults give iso_victim
  virtual function int unsigned iso_port_tenant(int unsigned port, int unsigned aggressor);
    return aggressor;
  endfunction

  virtual function int unsigned iso_victim_mshr_min();
    return 16;
  endfunction

  virtual task iso_start();
    env.start();
  endtask

  virtual task iso_prepare();
  endtask

  virtual task iso_aggressor_on();
    foreach (env.dev[p]) if (p != victim_port) env.dev[p].enabled = 1;
  endtask

  virtual task iso_aggressor_off();
  endtask

  virtual task iso_report();
  endtask

  virtual function void victim_read_seen(tb_iso_phase phase, tb_axi_txn txn,
                                         longint unsigned latency);
  endfunction

  // A victim tenant alone, then with an aggressor on the other three ports
  task iso_victim(int unsigned default_rate);
    int unsigned aggressor = 9;
    int unsigned aggressor_rate = default_rate;
    int unsigned aggressor_writes = 100;
    int unsigned aggressor_mshr_max = 96;
    int unsigned aggressor_pages = 4096;
    int unsigned warm_cycles;
    int unsigned phase_cycles;
    longint unsigned pages[$];
    tb_addr_set aggressor_sets[int unsigned];
    tb_iso_phase solo = new("solo");
    tb_iso_phase shared = new("shared");
    real hit_ratio;
    real latency_ratio;
    if (!$value$plusargs("CYCLES=%d", phase_cycles)) phase_cycles = 40000;
    if (!$value$plusargs("WARM=%d", warm_cycles)) warm_cycles = 10000;
    void'($value$plusargs("AGGRESSOR_RATE=%d", aggressor_rate));
    void'($value$plusargs("AGGRESSOR_WRITES=%d", aggressor_writes));
    void'($value$plusargs("AGGRESSOR_MSHR_MAX=%d", aggressor_mshr_max));
    void'($value$plusargs("AGGRESSOR_PAGES=%d", aggressor_pages));
    if (!$value$plusargs("VICTIM_PORT=%d", victim_port)) victim_port = 0;
    if (victim_port >= NUM_DEV_PORTS) begin
      tb_log::error($sformatf("+VICTIM_PORT=%0d, want a device port", victim_port));
      return;
    end
    victim_tenant = 3;
    victim_reads_max = 8;
    victim_write_percent = 3;
    slow_limit = 100;

    // 128 pages, 512 KiB. Pages with equal low six page bits share their sets, so we put two
    // pages on most of the 64 set groups and six on four of them, which leaves the victim
    // capacity misses in its four ways.
    for (int group = 0; group < 64; group++) begin
      int unsigned count = group < 52 ? 2 : (group < 56 ? 6 : 0);
      for (int k = 0; k < count; k++) begin
        longint unsigned page;
        do begin
          page = (fresh_page() & ~64'h3F) | longint'(group);
        end while (used_groups.exists(
            page / ENTRIES_PER_TABLE_LINE
        ));
        pages.push_back(page);
        used_groups[page/ENTRIES_PER_TABLE_LINE] = 1;
      end
    end
    foreach (pages[i]) page_lines(pages[i], 0, LINES_PER_PAGE, victim_lines);
    foreach (victim_lines[i]) env.preload(victim_lines[i], random_line());

    // Aggressor lines over 4,096 further pages by default, 16 MiB, so nearly every access misses.
    // Every aggressor tenant gets a range of its own.
    for (int p = 0; p < NUM_DEV_PORTS; p++) begin
      int unsigned tenant = iso_port_tenant(p, aggressor);
      if (p == victim_port || aggressor_sets.exists(tenant)) continue;
      aggressor_sets[tenant] = new();
      for (int i = 0; i < aggressor_pages; i++) begin
        page_lines(fresh_page(), 0, LINES_PER_PAGE, aggressor_sets[tenant].lines);
      end
    end

    env.set_memory_latency(100, 100, 100, 1);
    iso_start();
    directed_mode();

    // Partitions and limits
    env.set_all_tenants(TREG_WAY_MASK, 32'hFFF0);
    env.set_tenant(victim_tenant, TREG_WAY_MASK, 32'h000F);
    env.set_tenant(victim_tenant, ISO_TREG_MSHR_MIN, iso_victim_mshr_min());
    foreach (aggressor_sets[tenant]) begin
      env.set_tenant(tenant, ISO_TREG_MSHR_MAX, aggressor_mshr_max);
      env.set_tenant(tenant, ISO_TREG_INGRESS_RATE, aggressor_rate);
      env.set_tenant(tenant, ISO_TREG_INGRESS_DEPTH, 64);
    end
    foreach (aggressor_sets[tenant]) begin
      string ports = "";
      for (int p = 0; p < NUM_DEV_PORTS; p++) begin
        if (p != victim_port && iso_port_tenant(p, aggressor) == tenant) begin
          ports = {ports, $sformatf(" %0d", p)};
        end
      end
      $display(
          "iso_victim: victim tenant %0d on port %0d (ways 0x000F, MSHR_MIN %0d, %0d reads open, %0d%% writes, %0d lines), aggressor tenant %0d on ports%s (ways 0xFFF0, MSHR_MAX %0d, INGRESS_RATE %0d, write chance %0d%%, %0d lines), 100-cycle memory",
          victim_tenant, victim_port, iso_victim_mshr_min(), victim_reads_max,
          victim_write_percent, victim_lines.size(), tenant, ports, aggressor_mshr_max, aggressor_rate,
          aggressor_writes, aggressor_sets[tenant].lines.size());
    end

    for (int p = 0; p < NUM_DEV_PORTS; p++) begin
      if (p == victim_port) continue;
      env.dev[p].addr_set = aggressor_sets[iso_port_tenant(p, aggressor)];
      env.dev[p].random_tenant = 0;
      env.dev[p].tenant = iso_port_tenant(p, aggressor);
      env.dev[p].single_lines = 1;
      env.dev[p].full_writes = 1;
      env.dev[p].stray_strobes = 0;
      env.dev[p].read_percent = 100;
      env.dev[p].write_percent = aggressor_writes;
      env.dev[p].max_reads = 32;
      env.dev[p].max_writes = 32;
      env.dev[p].id_count = 16;
    end

    iso_prepare();

    // Compulsory misses first, then the victim alone, then with the aggressor
    env.sweep(victim_lines, victim_tenant);
    victim_stop = 0;
    fork
      victim_run();
      begin
        env.cycles(warm_cycles);
        victim_measure(solo, phase_cycles);
        iso_aggressor_on();
        $display("iso_victim: aggressor on from cycle %0d", env.now);
        env.cycles(warm_cycles);
        victim_measure(shared, phase_cycles);
        victim_stop = 1;
      end
    join
    iso_aggressor_off();
    env.drain(40000);
    solo.show();
    shared.show();
    begin
      int unsigned read_beats = 0;
      int unsigned write_beats = 0;
      foreach (env.dev[p]) begin
        if (p == victim_port) continue;
        read_beats += env.dev[p].read_beats;
        write_beats += env.dev[p].write_beats;
      end
      $display("iso_victim aggressor: %0d read beats, %0d write beats on its three ports",
               read_beats, write_beats);
    end
    iso_report();

    // Figures against the targets
    if (solo.hits + solo.misses == 0 || solo.slow_reads < 100 || shared.slow_reads == 0) begin
      tb_log::error($sformatf(
                    "iso_victim: too little to measure (solo accesses %0d, slow reads %0d solo %0d shared)",
                    solo.hits + solo.misses,
                    solo.slow_reads,
                    shared.slow_reads
                    ));
      return;
    end
    hit_ratio = shared.hit_rate() / solo.hit_rate();
    latency_ratio = shared.mean_miss_latency() / solo.mean_miss_latency();
    $display(
        "iso_victim hit_rate_kept=%0.4f (target at least %0.2f) miss_latency_rise=%0.4f (target at most %0.2f)",
        hit_ratio, ISO_HIT_RATE_KEPT, latency_ratio, ISO_MISS_LATENCY_RISE);
    tb_log::check(hit_ratio >= ISO_HIT_RATE_KEPT, $sformatf(
                  "victim hit rate %0.4f with the aggressor is %0.4f of its solo %0.4f, below %0.2f",
                  shared.hit_rate(),
                  hit_ratio,
                  solo.hit_rate(),
                  ISO_HIT_RATE_KEPT
                  ));
    tb_log::check(latency_ratio <= ISO_MISS_LATENCY_RISE, $sformatf(
                  "victim mean miss latency %0.1f with the aggressor is %0.4f of its solo %0.1f, above %0.2f",
                  shared.mean_miss_latency(),
                  latency_ratio,
                  solo.mean_miss_latency(),
                  ISO_MISS_LATENCY_RISE
                  ));
    expect_no_faults();
  endtask

  // -------------------------------------------------------------------------
  // Migration bandwidth

  // Eight untouched lines of one page after another, so every page crosses the threshold
  task page_stream(int port, int unsigned tenant, longint unsigned first_page, int unsigned stride);
    longint unsigned page = first_page;
    int unsigned index = 0;
    tb_axi_txn open[$];
    while (!stream_stop || open.size() > 0) begin
      @(posedge env.sys.clk);
      for (int i = open.size() - 1; i >= 0; i--) if (open[i].done) open.delete(i);
      while (!stream_stop && open.size() < 8) begin
        // Lines 0, 9, 18 and so on, two in every bank
        open.push_back(env.dev[port].read_line(
                       page_line(page, 9 * index), AXI_ID_W'(pick(8)), AXI_USER_W'(tenant)));
        index++;
        if (index == 8) begin
          index = 0;
          page += stride;
        end
      end
    end
  endtask

  task mig_bandwidth();
    int unsigned tenants[NUM_DEV_PORTS] = '{1, 6, 11, 14};
    int unsigned rates[NUM_DEV_PORTS] = '{8, 16, 32, 48};
    int unsigned depths[NUM_DEV_PORTS] = '{64, 64, 128, 256};
    longint unsigned frames = 4096;
    int unsigned warm_cycles = 20000;
    int unsigned stride = 1;
    longint unsigned stream_base;
    longint unsigned first_pages[NUM_DEV_PORTS];
    cycle_t window_start;
    cycle_t window_end;
    tb_fault_t faults[$];

    // Each tenant streams through its own range of 65,536 pages, by default page after page, so
    // that 16 pages share each remap table line
    void'($value$plusargs("PAGE_STRIDE=%d", stride));
    stream_base = (fresh_page() % ((64'd1 << PAGE_W) - 5 * STREAM_PAGES)) & ~(STREAM_PAGES - 1);
    foreach (first_pages[p]) begin
      first_pages[p] = stream_base + p * (STREAM_PAGES + 1000);
    end
    for (
        longint unsigned g = stream_base / ENTRIES_PER_TABLE_LINE;
        g < (stream_base + 5 * STREAM_PAGES) / ENTRIES_PER_TABLE_LINE;
        g++
    ) begin
      used_groups[g] = 1;
    end

    env.start_tiered(RESET_FRAME_FIRST, frames);
    directed_mode();
    tier_config(4, 1024, 0, 0, 0);
    env.set_all_tenants(TREG_HOT_QUOTA, 4096);
    foreach (tenants[p]) begin
      env.set_tenant(tenants[p], TREG_MIG_RATE, rates[p]);
      env.set_tenant(tenants[p], TREG_MIG_DEPTH, depths[p]);
    end

    stream_stop = 0;
    fork
      page_stream(0, tenants[0], first_pages[0], stride);
      page_stream(1, tenants[1], first_pages[1], stride);
      page_stream(2, tenants[2], first_pages[2], stride);
      page_stream(3, tenants[3], first_pages[3], stride);
      begin
        env.cycles(1000);
        env.apb.write(REG_TIER_CTRL, TIER_PROMOTE);
        env.cycles(warm_cycles);
        window_start = env.now;
        env.cycles(MIG_WINDOW);
        window_end  = env.now;
        stream_stop = 1;
      end
    join

    // Per tenant, operations started and commits in the window. The tokens are charged at the
    // start, and the frame table write that hands over the frame is the first sign of it at the
    // ports.
    foreach (tenants[p]) begin
      int unsigned tenant = tenants[p];
      longint unsigned starts = 0;
      longint unsigned commits = 0;
      real budget = real'(rates[p]) * real'(window_end - window_start) / 256.0;
      real start_ratio;
      real commit_ratio;
      foreach (env.ctx.tiers.frame_events[i]) begin
        tb_frame_event_t item = env.ctx.tiers.frame_events[i];
        if (item.at >= window_start && item.at < window_end && item.new_entry[FRAME_VALID]
            && !item.old_entry[FRAME_VALID] && item.new_entry[29:26] == tenant) begin
          starts++;
        end
      end
      foreach (env.ctx.tiers.remap_events[i]) begin
        tb_remap_event_t item = env.ctx.tiers.remap_events[i];
        if (item.at >= window_start && item.at < window_end && item.new_entry[REMAP_IN_HBM]
            && !item.old_entry[REMAP_IN_HBM] && item.new_entry[27:24] == tenant) begin
          commits++;
        end
      end
      start_ratio  = real'(64 * starts) / budget;
      commit_ratio = real'(64 * commits) / budget;
      $display(
          "mig_bandwidth tenant %0d: MIG_RATE %0d MIG_DEPTH %0d, budget=%0.0f lines in %0d cycles, measured=%0d lines started (ratio=%0.4f), %0d lines committed (ratio %0.4f)",
          tenant, rates[p], depths[p], budget, window_end - window_start, 64 * starts, start_ratio,
          64 * commits, commit_ratio);
      tb_log::check(
          start_ratio >= 1.0 - MIG_BUDGET_TOLERANCE && start_ratio <= 1.0 + MIG_BUDGET_TOLERANCE,
          $sformatf(
          "tenant %0d started %0d lines of migration, %0.4f of its budget %0.0f",
          tenant,
          64 * starts,
          start_ratio,
          budget
          ));
      tb_log::check(
          commit_ratio >= 1.0 - MIG_BUDGET_TOLERANCE && commit_ratio <= 1.0 + MIG_BUDGET_TOLERANCE,
          $sformatf(
          "tenant %0d committed %0d lines of migration, %0.4f of its budget %0.0f",
          tenant,
          64 * commits,
          commit_ratio,
          budget
          ));
    end

    // At rest, tables and counters
    env.apb.write(REG_TIER_CTRL, 0);
    env.wait_memory_quiet(3000);
    env.ctx.tiers.check_at_rest("end of mig_bandwidth");
    check_migration_counters();
    env.read_faults(faults);
    foreach (faults[i]) begin
      tb_log::error($sformatf(
                    "unexpected fault %s source %0d tenant %0d line %h",
                    faults[i].kind.name(),
                    faults[i].source,
                    faults[i].tenant,
                    faults[i].line
                    ));
    end
  endtask

  // Sixteen pages of one remap table line, four for each of four tenants, cross together, so
  // their entry reads, walks and commits meet on one table line
  task mig_table_line();
    int unsigned tenants[4] = '{2, 3, 4, 5};
    longint unsigned first_page = fresh_page() & ~longint'(ENTRIES_PER_TABLE_LINE - 1);
    line_t lines[4][$];
    cycle_t start;
    int unsigned waited = 0;
    for (int k = 0; k < ENTRIES_PER_TABLE_LINE; k++) begin
      preload_page(first_page + k);
      page_lines(first_page + k, 0, 8, lines[k%4]);
    end

    env.start_tiered(RESET_FRAME_FIRST, TEST_FRAMES);
    directed_mode();
    tier_config(8, 8, TIER_PROMOTE, 0, 0);
    start = env.now;
    fork
      env.sweep(lines[0], tenants[0]);
      env.sweep(lines[1], tenants[1]);
      env.sweep(lines[2], tenants[2]);
      env.sweep(lines[3], tenants[3]);
    join

    // Every page crosses once and has a place in its tenant's queue, so every page promotes
    while (env.ctx.tiers.frame_of_page.size() < ENTRIES_PER_TABLE_LINE && waited < 30000) begin
      env.cycles(100);
      waited += 100;
    end
    $display(
        "mig_table_line: %0d of %0d pages of table line %h in HBM %0d cycles after the first fill",
        env.ctx.tiers.frame_of_page.size(), ENTRIES_PER_TABLE_LINE, env.ctx.tiers.remap_line(
        first_page), env.now - start);
    tb_log::check(
        env.ctx.tiers.frame_of_page.size() == ENTRIES_PER_TABLE_LINE, $sformatf(
        "%0d of %0d pages promoted", env.ctx.tiers.frame_of_page.size(), ENTRIES_PER_TABLE_LINE));
    env.wait_memory_quiet(500);
    env.apb.write(REG_TIER_CTRL, 0);
    env.ctx.tiers.check_at_rest("end of mig_table_line");
    check_migration_counters();
    for (int k = 0; k < ENTRIES_PER_TABLE_LINE; k += 5)
      read_page_back(first_page + k, tenants[k%4]);
    expect_no_faults();
  endtask
endclass
