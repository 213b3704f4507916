// Isolation of a victim tenant under further aggressor patterns

localparam int unsigned ISO_AGGRESSOR = 9;
localparam int unsigned ISO_SECOND_AGGRESSOR = 10;
localparam int unsigned ISO_PROMOTER = 12;
localparam int unsigned ISO_EVICTOR = 13;
localparam int unsigned ISO_PROMOTE_THRESHOLD = 16;
localparam int unsigned ISO_AGGRESSOR_HOT_QUOTA = 64;
localparam logic [31:0] ISO_ONE_WAY = 32'h0010;

// Parked writes: dirty lines per bank, pages that evict them and the slow commit
localparam int unsigned ISO_PARK_LINES = 6;
localparam int unsigned ISO_PARK_CONFLICTS = 16;
localparam int unsigned ISO_COMMIT_WRITE_LATENCY = 3000;
localparam int unsigned ISO_CONFLICTS_OPEN = 48;
localparam int unsigned ISO_ROUND_ID = 32;
localparam int unsigned ISO_ROUND_LIMIT = 30000;

// The smallest number of parked writes in one lane that holds its translate stage
localparam int unsigned ISO_PARK_LEAST = 5;

localparam int unsigned ISO_STREAM_ID = 16;

class tb_iso2_tests extends tb_starve_tests;
  string iso_variant;
  int unsigned aggressor_ports[$];

  // Promotion rounds of iso_parked_busy
  bit rounds_stop;
  bit rounds_running;
  int unsigned park_lines;
  int unsigned park_conflicts;
  int unsigned commit_write_latency;
  int unsigned rounds_done;
  int unsigned rounds_clean;
  int unsigned parked_most;
  int unsigned parked_total;
  longint unsigned promoted_pages[$];

  // Write-back buffer held by iso_starved_bank, and the victim's reads of that bank per phase
  longint unsigned held_sum;
  longint unsigned held_samples;
  longint unsigned bank_reads[string];
  longint unsigned bank_sum[string];
  longint unsigned bank_max[string];

  function new(tb_env env);
    super.new(env);
  endfunction

  task run_other(string name);
    case (name)
      "iso_two_aggressors", "iso_parked_busy", "iso_victim_min0", "iso_starved_bank": begin
        iso_variant = name;
        iso_victim(0);
      end
      default: super.run_other(name);
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Hooks of the isolation test

  // The second aggressor takes the last port that is not the victim's
  function int unsigned iso_port_tenant(int unsigned port, int unsigned aggressor);
    int unsigned last = victim_port == NUM_DEV_PORTS - 1 ? NUM_DEV_PORTS - 2 : NUM_DEV_PORTS - 1;
    if (iso_variant == "iso_two_aggressors" && port == last) return ISO_SECOND_AGGRESSOR;
    return aggressor;
  endfunction

  function int unsigned iso_victim_mshr_min();
    return iso_variant == "iso_victim_min0" ? 0 : super.iso_victim_mshr_min();
  endfunction

  task iso_start();
    if (iso_variant == "iso_parked_busy") env.start_tiered(RESET_FRAME_FIRST, TEST_FRAMES);
    else super.iso_start();
  endtask

  task iso_prepare();
    aggressor_ports.delete();
    for (int p = 0; p < NUM_DEV_PORTS; p++) if (p != victim_port) aggressor_ports.push_back(p);
    case (iso_variant)
      "iso_parked_busy": parked_prepare();
      "iso_starved_bank": starved_prepare();
      default: ;
    endcase
  endtask

  task iso_aggressor_on();
    case (iso_variant)
      "iso_parked_busy": begin
        super.iso_aggressor_on();
        rounds_running = 1;
        fork
          promotion_rounds();
        join_none
      end
      "iso_starved_bank": starved_on();
      default: super.iso_aggressor_on();
    endcase
  endtask

  task iso_aggressor_off();
    int unsigned waited = 0;
    rounds_stop  = 1;
    streams_quit = 1;
    while ((rounds_running || streams_running > 0) && waited < 2 * ISO_ROUND_LIMIT) begin
      env.cycles(1);
      waited++;
    end
    tb_log::check(!rounds_running && streams_running == 0, $sformatf(
                  "%s: aggressor threads still running %0d cycles after the shared phase",
                  iso_variant, waited));
  endtask

  task iso_report();
    case (iso_variant)
      "iso_parked_busy": parked_report();
      "iso_starved_bank": starved_report();
      default: ;
    endcase
  endtask

  function void victim_read_seen(tb_iso_phase phase, tb_axi_txn txn, longint unsigned latency);
    line_t line = txn.addr[FLAT_ADDR_W-1:LINE_OFFSET_W];
    if (iso_variant != "iso_starved_bank" || map_bank(line) != starved_bank) return;
    if (!bank_reads.exists(phase.name)) begin
      bank_reads[phase.name] = 0;
      bank_sum[phase.name]   = 0;
      bank_max[phase.name]   = 0;
    end
    bank_reads[phase.name]++;
    bank_sum[phase.name] += latency;
    if (latency > bank_max[phase.name]) bank_max[phase.name] = latency;
  endfunction

  // -------------------------------------------------------------------------
  // Parked writes of a busy aggressor

  task parked_prepare();
    if (!$value$plusargs("PARK_LINES=%d", park_lines)) park_lines = ISO_PARK_LINES;
    if (!$value$plusargs("PARK_CONFLICTS=%d", park_conflicts)) park_conflicts = ISO_PARK_CONFLICTS;
    if (!$value$plusargs("COMMIT_WRITE_LATENCY=%d", commit_write_latency)) begin
      commit_write_latency = ISO_COMMIT_WRITE_LATENCY;
    end

    // Only the promoter's pages become candidates
    tier_config(0, 0, TIER_PROMOTE, 0, 0);
    env.set_tenant(ISO_PROMOTER, TREG_HOT_THRESHOLD, ISO_PROMOTE_THRESHOLD);
    env.set_tenant(ISO_PROMOTER, TREG_FRAME_QUOTA, TEST_FRAMES);
    env.set_tenant(ISO_AGGRESSOR, TREG_HOT_QUOTA, ISO_AGGRESSOR_HOT_QUOTA);
    $display(
        "iso_parked_busy: promoter tenant %0d (HOT_THRESHOLD %0d), aggressor %0d dirties %0d lines of every bank of each page, tenant %0d reads %0d pages that evict them, HBM writes answered after %0d cycles from the last copy write to the commit",
        ISO_PROMOTER, ISO_PROMOTE_THRESHOLD, ISO_AGGRESSOR, park_lines, ISO_EVICTOR,
        park_conflicts, commit_write_latency);
  endtask

  task promotion_rounds();
    while (!rounds_stop) promotion_round();
    rounds_running = 0;
  endtask

  task wait_all(ref tb_axi_txn txns[$], input int unsigned open);
    while (txns.size() > open) begin
      env.wait_txn(txns[0], ISO_ROUND_LIMIT);
      void'(txns.pop_front());
    end
  endtask

  // One page of the promoter is promoted while lines the aggressor wrote are evicted. Once every
  // line has its copy write, HBM writes answer late, so the commit's table write is slow and
  // the aggressor's write-backs to the page wait for the commit.
  task promotion_round();
    longint unsigned page = fresh_page();
    line_t dirty[$];
    line_t reads[$];
    line_t conflicts[$];
    int unsigned per_bank[NUM_BANKS];
    int unsigned parked[NUM_BANKS];
    int unsigned parked_sum = 0;
    int unsigned parked_max = 0;
    cycle_t first_back = NEVER;
    cycle_t last_back = 0;
    int unsigned written = 0;
    int unsigned waited = 0;
    tb_axi_txn txns[$];
    cycle_t since = env.now;
    cycle_t take_at;
    cycle_t copied_at;
    cycle_t evicted_at;
    cycle_t commit_at;
    longint unsigned frame;
    logic [31:0] entry;
    bit clean;

    // Lines to dirty, the first of every bank, and lines for the promoter's reads
    foreach (per_bank[b]) per_bank[b] = 0;
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      line_t line = page_line(page, i);
      logic [BANK_W-1:0] bank = map_bank(line);
      if (per_bank[bank] < park_lines) begin
        dirty.push_back(line);
        per_bank[bank]++;
      end else if (reads.size() < ISO_PROMOTE_THRESHOLD) begin
        reads.push_back(line);
      end
    end

    // Pages with the same low eight page bits put line i in the same bank and set
    for (int k = 0; k < park_conflicts; k++) begin
      longint unsigned other;
      do begin
        other = (fresh_page() & ~64'hFF) | (page & 64'hFF);
      end while (used_groups.exists(
          other / ENTRIES_PER_TABLE_LINE
      ));
      used_groups[other/ENTRIES_PER_TABLE_LINE] = 1;
      foreach (dirty[i]) conflicts.push_back(page_line(other, dirty[i] % LINES_PER_PAGE));
    end
    preload_page(page);

    // The aggressor dirties its lines, then the promoter's fills cross the threshold
    foreach (dirty[i]) begin
      txns.push_back(env.dev[aggressor_ports[i%aggressor_ports.size()]].write_line(
                     dirty[i], random_line(), '1, AXI_ID_W'(ISO_ROUND_ID + i % 8),
                     AXI_USER_W'(ISO_AGGRESSOR)));
    end
    wait_all(txns, 0);
    foreach (reads[i]) begin
      txns.push_back(env.dev[aggressor_ports[i%aggressor_ports.size()]].read_line(
                     reads[i], AXI_ID_W'(ISO_ROUND_ID + 8 + i % 8), AXI_USER_W'(ISO_PROMOTER)));
    end
    wait_all(txns, 0);

    // Frame taken and every line written to it by the copy
    env.wait_frame_take(page, since, ISO_ROUND_LIMIT, take_at, frame);
    if (take_at == NEVER) begin
      tb_log::error($sformatf("iso_parked_busy: page %h got no frame within %0d cycles", page,
                              ISO_ROUND_LIMIT));
      rounds_stop = 1;
      return;
    end
    watch_frame(frame);
    while (written < LINES_PER_PAGE && waited < ISO_ROUND_LIMIT) begin
      env.cycles(2);
      waited += 2;
      written = 0;
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        written += env.ctx.hbm.writes_of.exists((frame << LINE_IN_PAGE_W) + i);
      end
    end
    if (written < LINES_PER_PAGE) begin
      tb_log::error($sformatf("iso_parked_busy: %0d of %0d lines of page %h copied to frame %h in %0d cycles",
                              written, LINES_PER_PAGE, page, frame, waited));
      rounds_stop = 1;
      return;
    end
    foreach (env.hbm[p]) env.hbm[p].write_latency = commit_write_latency;
    copied_at = env.now;

    // Another tenant's reads of the other pages evict the dirty lines. It has no threshold, so
    // these pages never promote.
    foreach (conflicts[i]) begin
      txns.push_back(env.dev[aggressor_ports[i%aggressor_ports.size()]].read_line(
                     conflicts[i], AXI_ID_W'(ISO_ROUND_ID + 16 + (i / aggressor_ports.size()) % 16),
                     AXI_USER_W'(ISO_EVICTOR)));
      wait_all(txns, ISO_CONFLICTS_OPEN);
    end
    wait_all(txns, 0);
    evicted_at = env.now;

    env.wait_remap_change(page, take_at, ISO_ROUND_LIMIT, commit_at, entry);
    foreach (env.hbm[p]) env.hbm[p].write_latency = 0;
    if (commit_at == NEVER) begin
      tb_log::error($sformatf("iso_parked_busy: page %h in frame %h not committed within %0d cycles",
                              page, frame, ISO_ROUND_LIMIT));
      rounds_stop = 1;
      return;
    end
    tb_log::check(entry == remap_word(ISO_PROMOTER, 0, 1, frame), $sformatf(
                  "iso_parked_busy: remap entry %h of page %h after its commit, want tenant %0d in frame %h",
                  entry, page, ISO_PROMOTER, frame));
    promoted_pages.push_back(page);

    // The wake comes after the B of the commit's table write, so a dirty line evicted before
    // then and written to the frame after the commit's table write waited in a park place
    env.cycles(commit_write_latency + 1000);
    foreach (parked[b]) parked[b] = 0;
    foreach (dirty[i]) begin
      longint unsigned frame_line = (frame << LINE_IN_PAGE_W) + dirty[i] % LINES_PER_PAGE;
      if (env.ctx.hbm.count_between(1, frame_line, commit_at, env.now) > 0) begin
        cycle_t times[$] = env.ctx.hbm.watched_writes[frame_line];
        parked[map_bank(dirty[i])]++;
        foreach (times[k]) begin
          cycle_t at = times[k];
          if (at <= commit_at) continue;
          if (at < first_back) first_back = at;
          if (at > last_back) last_back = at;
          break;
        end
      end
    end
    foreach (parked[b]) begin
      parked_sum += parked[b];
      if (parked[b] > parked_max) parked_max = parked[b];
    end
    clean = evicted_at <= commit_at + commit_write_latency;
    rounds_done++;
    if (clean) begin
      rounds_clean++;
      parked_total += parked_sum;
      if (parked_max > parked_most) parked_most = parked_max;
    end
    $display(
        "iso_parked_busy round %0d: page %h frame %h, frame take %0d, copy written %0d, commit table write %0d, evictions done %0d, dirty lines written to the frame after the table write %0d (per bank %0d %0d %0d %0d) from %0d to %0d%s",
        rounds_done, page, frame, take_at, copied_at, commit_at, evicted_at, parked_sum,
        parked[0], parked[1], parked[2], parked[3], first_back == NEVER ? 0 : first_back,
        last_back, clean ? "" : ", evictions not done by the earliest wake");
  endtask

  task parked_report();
    $display(
        "iso_parked_busy: %0d promotion rounds, %0d with every eviction before the earliest wake, %0d dirty lines returned after their commit in those, at most %0d in one bank",
        rounds_done, rounds_clean, parked_total, parked_most);
    tb_log::check(parked_most >= ISO_PARK_LEAST, $sformatf(
                  "iso_parked_busy: at most %0d parked writes of the aggressor returned in one bank after a commit, want %0d",
                  parked_most, ISO_PARK_LEAST));
    env.apb.write(REG_TIER_CTRL, 0);
    env.wait_memory_quiet(500);
    env.ctx.tiers.check_at_rest("end of iso_parked_busy");
    check_migration_counters();
    if (promoted_pages.size() > 0) read_page_back(promoted_pages[$], ISO_PROMOTER);
  endtask

  // -------------------------------------------------------------------------
  // Starved write-back buffer

  task starved_prepare();
    line_t base;
    env.set_tenant(ISO_AGGRESSOR, TREG_WAY_MASK, ISO_ONE_WAY);
    foreach (env.ddr[p]) env.ddr[p].write_latency = STARVE_WRITE_LATENCY;
    starved_bank = BANK_W'(pick(NUM_BANKS));
    base = fresh_base();
    for (int unsigned k = 0; k < STARVE_STREAMS; k++) begin
      stream_lines[k][0] = bank_slot_line(base, k);
      stream_lines[k][1] = stream_lines[k][0] ^ (line_t'(1) << STARVE_TAG_BIT);
      env.preload(stream_lines[k][0], random_line());
      env.preload(stream_lines[k][1], random_line());
    end
    $display(
        "iso_starved_bank: aggressor %0d has way mask %h and runs %0d read-then-write streams in bank %0d, DDR5 writes answered after %0d cycles",
        ISO_AGGRESSOR, ISO_ONE_WAY, STARVE_STREAMS, starved_bank, STARVE_WRITE_LATENCY);
  endtask

  // One stream alternates between two lines of one set, so every read misses and evicts the
  // other line dirty
  task aggressor_stream(int unsigned index);
    int unsigned port = aggressor_ports[index%aggressor_ports.size()];
    logic [AXI_ID_W-1:0] id = AXI_ID_W'(ISO_STREAM_ID + index);
    int unsigned side = 0;
    while (!streams_quit) begin
      tb_axi_txn txn;
      line_t line = stream_lines[index][side];
      txn = env.dev[port].read_line(line, id, AXI_USER_W'(ISO_AGGRESSOR));
      env.wait_txn(txn, 2 * STARVE_GIVE_UP);
      txn = env.dev[port].write_line(line, random_line(), '1, id, AXI_USER_W'(ISO_AGGRESSOR));
      env.wait_txn(txn, 2 * STARVE_GIVE_UP);
      side ^= 1;
      stream_rounds++;
    end
    streams_running--;
  endtask

  task held_monitor();
    while (!streams_quit) begin
      env.cycles(STARVE_POLL);
      held_sum += held_writes();
      held_samples++;
      note_held();
    end
  endtask

  task starved_on();
    streams_quit = 0;
    for (int unsigned k = 0; k < STARVE_STREAMS; k++) begin
      automatic int unsigned index = k;
      streams_running++;
      fork
        aggressor_stream(index);
      join_none
    end
    fork
      held_monitor();
    join_none
  endtask

  task starved_report();
    $display(
        "iso_starved_bank: %0d stream rounds, write-backs of bank %0d at the memory at most %0d, mean %0.1f",
        stream_rounds, starved_bank, held_peak,
        held_samples == 0 ? 0.0 : real'(held_sum) / real'(held_samples));
    foreach (bank_reads[name]) begin
      $display("iso_starved_bank %s: %0d victim reads in bank %0d, mean latency %0.1f, longest %0d",
               name, bank_reads[name], starved_bank,
               real'(bank_sum[name]) / real'(bank_reads[name]), bank_max[name]);
    end
    tb_log::check(held_peak >= STARVE_HELD_LEAST, $sformatf(
                  "iso_starved_bank: at most %0d write-backs of bank %0d at the memory, want %0d",
                  held_peak, starved_bank, STARVE_HELD_LEAST));
  endtask
endclass
