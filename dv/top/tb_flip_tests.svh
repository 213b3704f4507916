// Bias flip tests: software flips, flips asked for by host requests, and their crossings

localparam int unsigned FLIP_START = 0;
localparam int unsigned FLIP_TO_DEVICE = 1;
localparam int unsigned FLIP_BUSY = 0;
localparam int unsigned FLIP_DONE = 1;
localparam int unsigned FLIP_ERROR = 2;
localparam int unsigned FLIP_LIMIT = 20000;

class tb_flip_tests extends tb_tier_tests;
  longint unsigned next_frame = RESET_FRAME_FIRST + 1024;

  function new(tb_env env);
    super.new(env);
  endfunction

  task run_other(string name);
    case (name)
      "flip_host_dev_page": flip_host_dev_page();
      "flip_park_full": flip_park_full();
      "flip_to_device_host_m": flip_to_device_host_m();
      "flip_random": flip_random();
      "flip_vs_promotion": flip_vs_promotion();
      "flip_error": flip_error();
      "flip_host_while_busy": flip_host_while_busy();
      "flip_busy_dev_traffic": flip_busy_dev_traffic();
      default: super.run_other(name);
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Helpers

  // Writes the page's remap entry before traffic, as software would
  function void set_entry(longint unsigned page, logic [31:0] entry);
    env.ctx.hbm.poke_word((longint'(RESET_REMAP_BASE) << PAGE_OFFSET_W) + 4 * page, entry);
    env.ctx.bias.set_bias(page, entry[REMAP_BIAS]);
  endfunction

  // A page at its DDR5 home, or placed in an HBM frame of its own before traffic
  function void make_page(longint unsigned page, bit to_device, bit in_hbm);
    if (in_hbm) begin
      env.ctx.tiers.place_page(page, next_frame, pick(NUM_TENANTS), to_device, env.ctx.ddr);
      env.ctx.bias.set_bias(page, to_device);
      next_frame++;
    end else begin
      set_entry(page, remap_word(0, to_device, 0, 0));
    end
  endfunction

  function void make_device_page(longint unsigned page, bit in_hbm);
    make_page(page, 1, in_hbm);
  endfunction

  // Gives a host copy back: a modified line is written back, a clean one dropped
  task host_release(line_t line);
    if (env.host.state_of(line) == HOST_M) begin
      tb_host_req back = env.host.request(HREQ_DIRTYEVICT, line, 0, '0, '0, 0);
      env.wait_req(back);
    end else if (env.host.state_of(line) != HOST_I) begin
      env.host.drop(line);
    end
  endtask

  function void same_bank_lines(longint unsigned page, logic [BANK_W-1:0] bank,
                                ref line_t lines[$]);
    lines.delete();
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      if (bank_of(page_line(page, i)) == bank) lines.push_back(page_line(page, i));
    end
  endfunction

  task start_flip(longint unsigned page, bit to_device, int unsigned tenant);
    env.ctx.bias.software_flip(page, to_device, env.now);
    env.apb.write(REG_FLIP_PAGE, 32'(page));
    env.apb.write(REG_FLIP_CMD,
                  (32'(tenant) << 4) | (32'(to_device) << FLIP_TO_DEVICE) | (32'h1 << FLIP_START));
    tb_log::count(to_device ? "flip_sw_to_device" : "flip_sw_to_host");
  endtask

  // Polls FLIP_STATUS until the flip has ended with DONE or ERROR
  task wait_flip(longint unsigned page, bit to_device, output logic [APB_DATA_W-1:0] status);
    int unsigned waited = 0;
    do begin
      env.apb.read(REG_FLIP_STATUS, status);
      if (!status[FLIP_BUSY] && (status[FLIP_DONE] || status[FLIP_ERROR])) break;
      env.cycles(20);
      waited += 20;
    end while (waited < FLIP_LIMIT);
    tb_log::check(!status[FLIP_BUSY] && (status[FLIP_DONE] || status[FLIP_ERROR]), $sformatf(
                  "flip of page %h to %s bias not ended after %0d cycles, FLIP_STATUS %h",
                  page,
                  bias_name(
                      to_device
                  ),
                  waited,
                  status
                  ));
    if (status[FLIP_BUSY]) show_flips();
    env.ctx.bias.software_flip_ended(page, to_device);
  endtask

  // For a flip that does not end: the flips asked for, and the table traffic of their pages
  function void show_flips();
    foreach (env.ctx.bias.to_device_asked[page])
    show_table_line(page, "to device", env.ctx.bias.to_device_asked[page]);
    foreach (env.ctx.bias.to_host_asked[page])
    show_table_line(page, "to host", env.ctx.bias.to_host_asked[page]);
  endfunction

  function void show_table_line(longint unsigned page, string kind, cycle_t asked);
    longint unsigned line = env.ctx.tiers.remap_line(page);
    $display(
        "flip %s of page %h asked at %0d: table line %h read %0d times (last at %0d), written %0d times (last at %0d), entry %h",
        kind, page, asked, line, env.ctx.hbm.reads_of.exists(line
        ) ? env.ctx.hbm.reads_of[line] : 0, env.ctx.hbm.read_at.exists(line
        ) ? env.ctx.hbm.read_at[line] : 0, env.ctx.hbm.writes_of.exists(line
        ) ? env.ctx.hbm.writes_of[line] : 0, env.ctx.hbm.write_at.exists(line
        ) ? env.ctx.hbm.write_at[line] : 0, env.ctx.tiers.remap_entry(page));
  endfunction

  // A software flip that must succeed: DONE, and the entry changed in its bias only
  task flip_ok(longint unsigned page, bit to_device, int unsigned tenant);
    logic [31:0] entry_before = env.ctx.tiers.remap_entry(page);
    logic [31:0] want = entry_before;
    logic [APB_DATA_W-1:0] status;
    want[REMAP_BIAS] = to_device;
    start_flip(page, to_device, tenant);
    wait_flip(page, to_device, status);
    tb_log::check(status == (32'h1 << FLIP_DONE), $sformatf(
                  "flip of page %h to %s bias ended with FLIP_STATUS %h, want DONE alone",
                  page,
                  bias_name(
                      to_device
                  ),
                  status
                  ));
    tb_log::check(env.ctx.tiers.remap_entry(page) == want, $sformatf(
                  "page %h remap entry %h after the flip, was %h, want %h",
                  page,
                  env.ctx.tiers.remap_entry(
                      page
                  ),
                  entry_before,
                  want
                  ));
  endtask

  // Every fault so far must be a HOST_BIAS that the model allows
  task expect_bias_faults_only(string when, bit quiet = 0);
    tb_fault_t others[$];
    collect_bias_faults(others, quiet);
    foreach (others[i]) begin
      tb_log::error($sformatf(
                    "%s: unexpected fault %s source %0d tenant %0d line %h",
                    when,
                    others[i].kind.name(),
                    others[i].source,
                    others[i].tenant,
                    others[i].line
                    ));
    end
  endtask

  function int unsigned host_bias_faults();
    return tb_log::seen("flip_host_bias_fault");
  endfunction

  // -------------------------------------------------------------------------

  // Host RdShared, RdOwn and WrLine to a device-biased page, with the line modified in the bank,
  // exclusive in the bank, or not cached
  task flip_host_dev_page();
    akm_hreq_e ops[3] = '{HREQ_RDSHARED, HREQ_RDOWN, HREQ_WRLINE};
    string kinds[3] = '{"modified in the bank", "exclusive in the bank", "not cached"};
    env.start();
    directed_mode();
    for (int round = 0; round < 18; round++) begin
      akm_hreq_e op = ops[round%3];
      int unsigned cached = (round / 3) % 3;
      int unsigned tenant = 1 + pick(NUM_TENANTS - 1);
      longint unsigned page = fresh_page();
      line_t line = page_line(page, pick(LINES_PER_PAGE));
      line_t other = page_line(page, (line % LINES_PER_PAGE + 1 + pick(62)) % LINES_PER_PAGE);
      string text = $sformatf(
          "round %0d: host %s to a device-biased page, line %s", round, op.name(), kinds[cached]
      );
      logic [31:0] entry_before;
      logic [31:0] after;
      cycle_t since;
      cycle_t changed;
      int unsigned faults_before = host_bias_faults();
      tb_host_req req;
      tb_axi_txn txn;

      make_device_page(page, round >= 9);
      preload_page(page);
      entry_before = env.ctx.tiers.remap_entry(page);
      if (cached == 0) begin
        txn = env.dev[round%4].write_line(line, random_line(), chance(50) ? '1 : random_mask(), 2,
                                          AXI_USER_W'(tenant));
        env.wait_txn(txn);
      end else if (cached == 1) begin
        check_line(line, round % 4);
      end
      check_line(other, (round + 1) % 4);

      since = env.now;
      req   = env.host.request(op, line, TENANT_W'(tenant), random_line(), random_mask(), pick(3));
      env.wait_req(req, FLIP_LIMIT);
      tb_log::check(req.complete && !req.got_err, {text, ": not answered, or answered GO_ERR"});
      changed = env.ctx.tiers.remap_change_at(page, since, after);
      tb_log::check(changed != NEVER && !after[REMAP_BIAS], $sformatf(
                    "%s: no table write to host bias after the request", text));
      if (changed != NEVER && op != HREQ_WRLINE) begin
        tb_log::check(
            req.granted > changed, $sformatf(
            "%s: granted at %0d, table changed to host bias at %0d", text, req.granted, changed));
      end
      after = entry_before;
      after[REMAP_BIAS] = 1'b0;
      tb_log::check(env.ctx.tiers.remap_entry(page) == after, $sformatf(
                    "%s: remap entry %h, was %h, want %h",
                    text,
                    env.ctx.tiers.remap_entry(
                        page
                    ),
                    entry_before,
                    after
                    ));
      expect_bias_faults_only(text);
      tb_log::check(host_bias_faults() - faults_before == 1, $sformatf(
                    "%s: %0d HOST_BIAS faults, want one", text, host_bias_faults() - faults_before
                    ));
      check_bias_faults_seen(text);

      // The page is host-biased now, so the host's copy and the device meet as usual
      if (env.host.state_of(line) == HOST_E) begin
        env.host.store(line, random_line(), random_mask(), env.now);
      end
      if (env.host.state_of(line) != HOST_I) env.host.load(line, env.now);
      host_release(line);
      check_line(line, (round + 2) % 4);
      check_line(other, (round + 3) % 4);
      host_check_line(other);
      check_written_back(line);
    end
    require_cover("flip_to_host_commit", 18);
    require_cover("flip_host_answered_after_flip", 12);
    expect_bias_faults_only("end of flip_host_dev_page");
  endtask

  // Device misses hold MSHRs on two lines of a device-biased page and more than 32 device reads
  // of one of them fill the bank's replay queue when a host request asks for a flip
  task flip_park_full();
    env.set_memory_latency(150, 250, 100, 0);
    env.start();
    directed_mode();
    for (int round = 0; round < 4; round++) begin
      int unsigned tenant = 2 + round;
      longint unsigned page = fresh_page();
      logic [BANK_W-1:0] bank = BANK_W'(pick(NUM_BANKS));
      line_t bank_lines[$];
      line_t line_a;
      line_t line_b;
      line_t line_c;
      line_t line_d;
      tb_axi_txn txns[$];
      tb_host_req reqs[$];
      string text = $sformatf("round %0d", round);

      make_device_page(page, round % 2 == 1);
      preload_page(page);
      same_bank_lines(page, bank, bank_lines);
      line_a = bank_lines[0];
      line_b = bank_lines[1];
      line_c = bank_lines[2];
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        if (bank_of(page_line(page, i)) != bank) begin
          line_d = page_line(page, i);
          break;
        end
      end

      // Two misses, then 40 reads and two writes of the first line behind them
      txns.push_back(env.dev[0].read_line(line_a, 1, AXI_USER_W'(tenant)));
      txns.push_back(env.dev[1].read_line(line_b, 1, AXI_USER_W'(tenant)));
      env.cycles(4);
      for (int k = 0; k < 40; k++) begin
        txns.push_back(env.dev[k%NUM_DEV_PORTS].read_line(
                       line_a, AXI_ID_W'(8 + k), AXI_USER_W'(tenant)));
        if (k == 13 || k == 29) begin
          txns.push_back(env.dev[(k+1)%NUM_DEV_PORTS].write_line(
                         line_a, random_line(), random_mask(), AXI_ID_W'(60), AXI_USER_W'(tenant)));
        end
      end
      env.cycles(round * 8);

      // The host requests that ask for the flip, one in the full bank and one elsewhere
      reqs.push_back(env.host.request(
                     round % 2 == 0 ? HREQ_RDSHARED : HREQ_WRLINE,
                     line_c,
                     TENANT_W'(tenant),
                     random_line(),
                     random_mask(),
                     1
                     ));
      reqs.push_back(env.host.request(HREQ_RDOWN, line_d, TENANT_W'(tenant), '0, '0, 0));
      foreach (txns[i]) env.wait_txn(txns[i], FLIP_LIMIT);
      foreach (reqs[i]) env.wait_req(reqs[i], FLIP_LIMIT);
      foreach (txns[i]) begin
        foreach (txns[i].resp[j]) begin
          tb_log::check(txns[i].resp[j] == AXI_RESP_OKAY, $sformatf(
                        "%s: device access to line %h answered %0d",
                        text,
                        txns[i].beats[0].line,
                        txns[i].resp[j]
                        ));
        end
      end
      foreach (reqs[i]) begin
        tb_log::check(reqs[i].complete && !reqs[i].got_err, $sformatf(
                      "%s: host %s line %h not answered, or answered GO_ERR",
                      text,
                      reqs[i].op.name(),
                      reqs[i].line
                      ));
      end
      tb_log::check(!env.ctx.bias.device_biased(page) && !env.ctx.tiers.remap_entry(page
                    ) [REMAP_BIAS], $sformatf(
                    "%s: page %h still device-biased after the host requests", text, page));
      expect_bias_faults_only(text);
      check_bias_faults_seen(text);

      // Data of every line involved, from both sides
      if (env.host.state_of(line_d) == HOST_E) begin
        env.host.store(line_d, random_line(), random_mask(), env.now);
      end
      check_line(line_a, 1);
      check_line(line_b, 2);
      check_line(line_c, 3);
      check_line(line_d, 0);
      host_check_line(line_a);
      host_check_line(line_b);
      host_release(line_c);
      host_release(line_d);
      check_page_home(page);
    end
    require_cover("flip_to_host_commit", 4);
    expect_bias_faults_only("end of flip_park_full");
  endtask

  // A software flip to device bias while the host holds lines of the page modified, exclusive
  // and shared, and one of its dirty evictions crosses the flip
  task flip_to_device_host_m();
    env.start();
    directed_mode();
    for (int round = 0; round < 4; round++) begin
      int unsigned tenant = pick(NUM_TENANTS);
      longint unsigned page = fresh_page();
      line_t modified[$];
      line_t held[$];
      line_t banked[$];
      line_t evicted = page_line(page, 40);
      tb_host_req evict;
      tb_axi_txn txns[$];
      int unsigned snoops_before;
      int unsigned snoops_after;
      cycle_t since;
      logic [31:0] entry;
      string text = $sformatf("round %0d", round);

      make_page(page, 0, round % 2 == 1);
      preload_page(page);
      page_lines(page, 0, 8, modified);
      page_lines(page, 8, 8, held);
      page_lines(page, 16, 8, banked);
      foreach (modified[i]) begin
        host_take(modified[i], HREQ_RDOWN);
        env.host.store(modified[i], random_line(), chance(50) ? '1 : random_mask(), env.now);
      end
      foreach (held[i]) host_take(held[i], i % 2 == 0 ? HREQ_RDOWN : HREQ_RDSHARED);
      foreach (banked[i]) begin
        txns.push_back(env.dev[i%NUM_DEV_PORTS].write_line(
                       banked[i], random_line(), random_mask(), 3, AXI_USER_W'(tenant)));
      end
      foreach (txns[i]) env.wait_txn(txns[i]);
      host_take(evicted, HREQ_RDOWN);
      env.host.store(evicted, random_line(), '1, env.now);

      // The flip, with the eviction of one modified line sent around its start
      snoops_before = env.host.snoops;
      since = env.now;
      fork
        begin
          env.cycles(4 * round);
          evict = env.host.request(HREQ_DIRTYEVICT, evicted, 0, '0, '0, 0);
        end
        flip_ok(page, 1, tenant);
      join
      env.wait_req(evict);
      snoops_after = env.host.snoops;
      tb_log::check(snoops_after - snoops_before >= modified.size() + held.size(), $sformatf(
                    "%s: %0d snoops during the flip, want one for each of the %0d lines the host held",
                    text,
                    snoops_after - snoops_before,
                    modified.size() + held.size()
                    ));
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        tb_log::check(env.host.state_of(page_line(page, i)) == HOST_I, $sformatf(
                      "%s: host still holds line %h (%s) after the flip to device bias",
                      text,
                      page_line(
                          page, i
                      ),
                      env.host.state_of(
                          page_line(page, i)
                      ).name()
                      ));
      end

      // Dirty host data survived the drain, and device writes now meet no snoop
      foreach (modified[i]) check_line(modified[i], i % NUM_DEV_PORTS);
      check_line(evicted, 1);
      txns.delete();
      foreach (modified[i]) begin
        txns.push_back(env.dev[(i+1)%NUM_DEV_PORTS].write_line(
                       modified[i], random_line(), random_mask(), 4, AXI_USER_W'(tenant)));
      end
      foreach (held[i]) begin
        txns.push_back(env.dev[i%NUM_DEV_PORTS].write_line(
                       held[i], random_line(), '1, 5, AXI_USER_W'(tenant)));
      end
      foreach (txns[i]) env.wait_txn(txns[i]);
      tb_log::check(
          env.host.snoops == snoops_after, $sformatf(
          "%s: %0d snoops after the flip to device bias", text, env.host.snoops - snoops_after));
      check_page_home(page);
      read_page_back(page, tenant);

      // A second flip to the bias the page has ends without touching the table
      since = env.now;
      flip_ok(page, 1, tenant);
      tb_log::check(env.ctx.tiers.remap_change_at(page, since, entry) == NEVER, $sformatf(
                    "%s: a flip to the bias the page had wrote its entry (%h)", text, entry));
    end

    // A START written while a flip is busy is ignored, so the page ends device-biased
    begin
      longint unsigned page = fresh_page();
      line_t modified[$];
      logic [APB_DATA_W-1:0] status;
      logic [31:0] entry;
      preload_page(page);
      page_lines(page, 0, 8, modified);
      foreach (modified[i]) begin
        host_take(modified[i], HREQ_RDOWN);
        env.host.store(modified[i], random_line(), random_mask(), env.now);
      end
      start_flip(page, 1, 1);
      env.apb.read(REG_FLIP_STATUS, status);
      if (status[FLIP_BUSY]) begin
        env.apb.write(REG_FLIP_CMD, (32'h1 << 4) | (32'h1 << FLIP_START));
        tb_log::count("flip_start_while_busy");
      end
      wait_flip(page, 1, status);
      tb_log::check(status == (32'h1 << FLIP_DONE), $sformatf(
                    "flip with a START written while busy ended with FLIP_STATUS %h", status));
      env.cycles(500);
      entry = env.ctx.tiers.remap_entry(page);
      tb_log::check(entry[REMAP_BIAS], $sformatf(
                    "page %h entry %h: a START written while busy flipped it back", page, entry));
      read_page_back(page, 1);
    end
    require_cover("flip_start_while_busy");
    require_cover("flip_to_device_commit", 5);
    require_cover("snoop_inv");
    expect_bias_faults_only("end of flip_to_device_host_m");
    check_bias_faults_seen("end of flip_to_device_host_m");
  endtask

  // Software flips both ways under random host and device traffic on the same pages
  task flip_random();
    int unsigned run_cycles;
    longint unsigned pages[$];
    line_t all_lines[$];
    int unsigned flips = 0;
    if (!$value$plusargs("CYCLES=%d", run_cycles)) run_cycles = 20000;
    for (int k = 0; k < 4; k++) begin
      longint unsigned page = fresh_page();
      bit taken[int];
      pages.push_back(page);
      if (k % 2 == 0) make_device_page(page, k == 2);
      while (taken.size() < 10) taken[pick(LINES_PER_PAGE)] = 1;
      foreach (taken[i]) begin
        all_lines.push_back(page_line(page, i));
        env.preload(page_line(page, i), random_line());
      end
    end
    env.dev_set.lines = all_lines;
    env.host_set.lines = all_lines;
    env.host.request_percent = 10;
    env.start();
    env.random_traffic(1);

    while (env.now < run_cycles) begin
      longint unsigned page = pages[pick(pages.size())];
      bit to_device = chance(50);
      int unsigned tenant = pick(NUM_TENANTS);
      cycle_t since = env.now;
      logic [31:0] entry_before = env.ctx.tiers.remap_entry(page);
      logic [APB_DATA_W-1:0] status;
      bit was_device = env.ctx.bias.device_biased(page);
      bit reached = 0;
      start_flip(page, to_device, tenant);
      wait_flip(page, to_device, status);
      flips++;
      tb_log::check(status == (32'h1 << FLIP_DONE), $sformatf(
                    "flip %0d of page %h to %s bias ended with FLIP_STATUS %h",
                    flips,
                    page,
                    bias_name(
                        to_device
                    ),
                    status
                    ));

      // The flip's own table write lies between the command and DONE, unless the page had the
      // bias already. Host requests may flip the page back to host bias at any time.
      foreach (env.ctx.tiers.remap_events[i]) begin
        tb_remap_event_t item = env.ctx.tiers.remap_events[i];
        if (item.page != page || item.at < since) continue;
        if (item.new_entry[REMAP_BIAS] == to_device && item.old_entry[REMAP_BIAS] != to_device)
          reached = 1;
      end
      tb_log::check(reached || was_device == to_device, $sformatf(
                    "flip %0d of page %h to %s bias ended DONE without a table write (entry %h)",
                    flips,
                    page,
                    bias_name(
                        to_device
                    ),
                    entry_before
                    ));
      expect_bias_faults_only($sformatf("after flip %0d", flips));
      env.cycles(100 + pick(400));
    end
    env.drain();
    expect_bias_faults_only("after the traffic");

    // Device bursts run past the traffic lines, and two writes from different ports to one line
    // may land in either order, so every line of the pages is read once to settle it
    begin
      line_t page_all[$];
      foreach (pages[i]) page_lines(pages[i], 0, LINES_PER_PAGE, page_all);
      env.sweep(page_all);
    end
    foreach (pages[i]) begin
      logic [31:0] entry = env.ctx.tiers.remap_entry(pages[i]);
      tb_log::check(entry[REMAP_BIAS] == env.ctx.bias.device_biased(pages[i]), $sformatf(
                    "page %h remap entry %h, model has it %s-biased",
                    pages[i],
                    entry,
                    bias_name(
                        env.ctx.bias.device_biased(pages[i])
                    )
                    ));
      check_page_home(pages[i]);
    end
    $display(
        "flip_random: %0d software flips, %0d table flips to device, %0d to host, %0d HOST_BIAS faults, %0d snoops",
        flips, env.ctx.bias.flips_to_device, env.ctx.bias.flips_to_host, host_bias_faults(),
        env.host.snoops);
    require_cover("flip_to_device_commit", 4);
    require_cover("flip_to_host_commit", 4);
    require_cover("flip_host_request_device_page");
    expect_bias_faults_only("end of flip_random", 1);
    check_bias_faults_seen("end of flip_random");
  endtask

  // A flip and a promotion of the same page asked for in one window
  task flip_vs_promotion();
    int unsigned threshold = 16;
    int signed offsets[4] = '{0, -40, 60, 0};
    logic [APB_DATA_W-1:0] dropped;
    env.start_tiered(RESET_FRAME_FIRST, TEST_FRAMES);
    directed_mode();
    tier_config(threshold, 16, TIER_PROMOTE, 0, 0);
    for (int round = 0; round < 4; round++) begin
      int unsigned tenant = 4 + round;
      longint unsigned page = fresh_page();
      bit to_device = round % 2 == 0;
      int signed offset = offsets[round];
      logic [APB_DATA_W-1:0] dropped_before;
      logic [APB_DATA_W-1:0] status;
      logic [31:0] entry;
      longint unsigned frame;
      cycle_t take_at;
      int unsigned waited = 0;
      string text = $sformatf("round %0d", round);

      if (!to_device) set_entry(page, remap_word(0, 1, 0, 0));
      preload_page(page);
      touch(page, 0, threshold - 1, tenant);
      env.cycles(200);
      read_reg(REG_DROPPED_CANDIDATES, dropped_before);

      // The crossing access and the flip command in one window
      fork
        begin
          if (offset > 0) env.cycles(offset);
          touch(page, threshold - 1, 1, tenant);
        end
        begin
          if (offset < 0) env.cycles(-offset);
          start_flip(page, to_device, tenant);
        end
      join
      wait_flip(page, to_device, status);
      tb_log::check(status == (32'h1 << FLIP_DONE), $sformatf(
                    "%s: flip ended with FLIP_STATUS %h", text, status));

      // A candidate that found the flip in flight is dropped, and fresh fills make it cross again
      while (!env.ctx.tiers.remap_entry(
          page
      ) [REMAP_IN_HBM] && waited < 4000) begin
        env.cycles(50);
        waited += 50;
      end
      if (!env.ctx.tiers.remap_entry(page) [REMAP_IN_HBM]) begin
        read_reg(REG_DROPPED_CANDIDATES, dropped);
        tb_log::check(dropped > dropped_before, $sformatf(
                      "%s: page %h neither promoted nor its candidate dropped", text, page));
        tb_log::count("flip_vs_promotion_dropped");
        env.flush(page_line(page, 0), page_line(page, LINES_PER_PAGE - 1), 0);
        touch(page, 16, 2 * threshold, tenant);
        waited = 0;
        while (!env.ctx.tiers.remap_entry(
            page
        ) [REMAP_IN_HBM] && waited < 6000) begin
          env.cycles(50);
          waited += 50;
        end
      end else begin
        tb_log::count("flip_vs_promotion_both");
      end
      env.wait_memory_quiet(200);
      entry   = env.ctx.tiers.remap_entry(page);
      take_at = env.ctx.tiers.frame_take_at(page, 0, frame);
      tb_log::check(take_at != NEVER && entry == remap_word(tenant, to_device, 1, frame), $sformatf(
                    "%s: remap entry %h, want frame %h of tenant %0d with %s bias",
                    text,
                    entry,
                    frame,
                    tenant,
                    bias_name(
                        to_device
                    )
                    ));
      check_page_home(page);
      read_page_back(page, tenant);
    end
    env.ctx.tiers.check_at_rest("end of flip_vs_promotion");
    check_migration_counters();
    expect_bias_faults_only("end of flip_vs_promotion");
  endtask

  // Host requests to a device-biased page while a software flip of another page runs, so the
  // flip they ask for must wait for the slot
  task flip_host_while_busy();
    env.start();
    directed_mode();
    for (int round = 0; round < 6; round++) begin
      longint unsigned busy_page = fresh_page();
      longint unsigned page = fresh_page();
      line_t modified[$];
      line_t first = page_line(page, pick(32));
      line_t second = page_line(page, 32 + pick(32));
      tb_host_req reqs[$];
      logic [APB_DATA_W-1:0] status;
      string text = $sformatf("round %0d", round);

      preload_page(busy_page);
      make_device_page(page, round % 2 == 1);
      preload_page(page);
      check_line(first, round % NUM_DEV_PORTS);
      page_lines(busy_page, 0, 8, modified);
      foreach (modified[i]) begin
        host_take(modified[i], HREQ_RDOWN);
        env.host.store(modified[i], random_line(), random_mask(), env.now);
      end

      start_flip(busy_page, 1, 2);
      env.cycles(10 * round);
      reqs.push_back(env.host.request(HREQ_RDSHARED, first, 3, '0, '0, 0));
      reqs.push_back(
          env.host.request(
          round % 3 == 0 ? HREQ_WRLINE : HREQ_RDOWN, second, 4, random_line(), random_mask(), 1));
      wait_flip(busy_page, 1, status);
      tb_log::check(status == (32'h1 << FLIP_DONE), $sformatf(
                    "%s: software flip ended with FLIP_STATUS %h", text, status));
      foreach (reqs[i]) env.wait_req(reqs[i], FLIP_LIMIT);
      foreach (reqs[i]) begin
        tb_log::check(reqs[i].complete && !reqs[i].got_err, $sformatf(
                      "%s: host %s line %h not answered, or answered GO_ERR",
                      text,
                      reqs[i].op.name(),
                      reqs[i].line
                      ));
      end
      tb_log::check(env.ctx.tiers.remap_entry(busy_page) [REMAP_BIAS] && !env.ctx.tiers.remap_entry(
                    page) [REMAP_BIAS], $sformatf(
                    "%s: entries %h and %h, want device bias then host bias",
                    text,
                    env.ctx.tiers.remap_entry(
                        busy_page
                    ),
                    env.ctx.tiers.remap_entry(
                        page
                    )
                    ));
      expect_bias_faults_only(text);
      check_bias_faults_seen(text);
      foreach (reqs[i])
      if (env.host.state_of(reqs[i].line) != HOST_I) env.host.load(reqs[i].line, env.now);
      foreach (reqs[i]) host_release(reqs[i].line);
      check_line(first, 1);
      check_line(second, 2);
      check_page_home(page);
      read_page_back(busy_page, 2);
    end
    require_cover("flip_to_host_commit", 6);
    require_cover("flip_to_device_commit", 6);
  endtask

  // As flip_host_while_busy, with random device traffic on the device-biased page throughout
  task flip_busy_dev_traffic();
    env.start();
    for (int round = 0; round < 4; round++) begin
      longint unsigned busy_page = fresh_page();
      longint unsigned page = fresh_page();
      line_t modified[$];
      line_t lines[$];
      tb_host_req reqs[$];
      logic [APB_DATA_W-1:0] status;
      string text = $sformatf("round %0d", round);
      bit taken[int];

      preload_page(busy_page);
      make_device_page(page, round % 2 == 1);
      preload_page(page);
      while (taken.size() < 10) taken[pick(LINES_PER_PAGE)] = 1;
      foreach (taken[i]) lines.push_back(page_line(page, i));
      directed_mode();
      page_lines(busy_page, 0, 8, modified);
      foreach (modified[i]) begin
        host_take(modified[i], HREQ_RDOWN);
        env.host.store(modified[i], random_line(), random_mask(), env.now);
      end

      env.dev_set.lines = lines;
      foreach (env.dev[p]) env.dev[p].enabled = 1;
      env.cycles(200);
      start_flip(busy_page, 1, 2);
      env.cycles(10 * round);
      for (int i = 0; i < 3; i++) begin
        reqs.push_back(env.host.request(i == 1 ? HREQ_RDOWN : HREQ_RDSHARED, lines[i], 3, '0, '0, 0
                       ));
      end
      wait_flip(busy_page, 1, status);
      tb_log::check(status == (32'h1 << FLIP_DONE), $sformatf(
                    "%s: software flip ended with FLIP_STATUS %h", text, status));
      foreach (reqs[i]) env.wait_req(reqs[i], FLIP_LIMIT);
      foreach (reqs[i]) begin
        tb_log::check(reqs[i].complete && !reqs[i].got_err, $sformatf(
                      "%s: host %s line %h not answered, or answered GO_ERR",
                      text,
                      reqs[i].op.name(),
                      reqs[i].line
                      ));
      end
      env.cycles(500);
      env.drain();
      tb_log::check(!env.ctx.tiers.remap_entry(page) [REMAP_BIAS], $sformatf(
                    "%s: entry %h, want host bias", text, env.ctx.tiers.remap_entry(page)));
      expect_bias_faults_only(text);
      check_bias_faults_seen(text);
      foreach (reqs[i])
      if (env.host.state_of(reqs[i].line) != HOST_I) env.host.load(reqs[i].line, env.now);
      foreach (reqs[i]) host_release(reqs[i].line);
      env.sweep(lines);
      read_page_back(busy_page, 2);
    end
    require_cover("flip_to_host_commit", 4);
  endtask

  // Memory errors on a flip's remap table read and write
  task flip_error();
    int unsigned tenant = 9;
    env.start();
    directed_mode();
    for (int round = 0; round < 3; round++) begin
      longint unsigned page = fresh_page();
      longint unsigned table_line = env.ctx.tiers.remap_line(page);
      bit to_device = round != 1;
      bit read_fault = round == 0;
      line_t owned[$];
      line_t banked[$];
      logic [31:0] entry_before;
      logic [APB_DATA_W-1:0] status;
      tb_fault_t faults[$];
      tb_axi_txn txns[$];
      string text = $sformatf(
          "round %0d: table write error on a flip to %s bias", round, bias_name(to_device)
      );

      if (read_fault)
        text = $sformatf(
            "round %0d: table read error on a flip to %s bias", round, bias_name(to_device)
        );
      if (!to_device) make_device_page(page, 0);
      preload_page(page);

      // The read error comes on a page nobody has touched, so its entry is cached nowhere
      if (!read_fault) begin
        page_lines(page, 0, 4, banked);
        foreach (banked[i]) begin
          txns.push_back(env.dev[i%NUM_DEV_PORTS].write_line(
                         banked[i], random_line(), random_mask(), 2, AXI_USER_W'(tenant)));
        end
        foreach (txns[i]) env.wait_txn(txns[i]);
        if (to_device) begin
          page_lines(page, 10, 4, owned);
          foreach (owned[i]) begin
            host_take(owned[i], HREQ_RDOWN);
            env.host.store(owned[i], random_line(), random_mask(), env.now);
          end
        end
      end
      entry_before = env.ctx.tiers.remap_entry(page);
      if (read_fault) env.ctx.hbm.read_error[table_line] = 1;
      else env.ctx.hbm.write_error[table_line] = 1;
      start_flip(page, to_device, tenant);
      wait_flip(page, to_device, status);
      env.ctx.hbm.read_error.delete(table_line);
      env.ctx.hbm.write_error.delete(table_line);
      tb_log::check(status == (32'h1 << FLIP_ERROR) || status == (32'h3 << FLIP_DONE), $sformatf(
                    "%s: FLIP_STATUS %h, want ERROR", text, status));
      tb_log::check(
          env.ctx.tiers.remap_entry(page) == entry_before, $sformatf(
          "%s: remap entry %h, was %h", text, env.ctx.tiers.remap_entry(page), entry_before));
      env.read_faults(faults);
      tb_log::check(faults.size() == 1, $sformatf(
                    "%s: %0d faults, want one FLIP_ERR", text, faults.size()));
      foreach (faults[i]) begin
        tb_log::check(faults[i].kind == FLT_FLIP_ERR && faults[i].source == FSRC_MIG, $sformatf(
                      "%s: fault %s source %0d, want FLIP_ERR from source %0d",
                      text,
                      faults[i].kind.name(),
                      faults[i].source,
                      FSRC_MIG
                      ));
      end
      if (status[FLIP_ERROR]) tb_log::count("flip_error_status");

      // Data is exact whatever the drain did, and the flip works once the memory does
      for (int i = 0; i < LINES_PER_PAGE; i += 3) check_line(page_line(page, i), i % NUM_DEV_PORTS);
      foreach (owned[i]) check_line(owned[i], i % NUM_DEV_PORTS);
      foreach (owned[i]) begin
        if (env.host.state_of(owned[i]) == HOST_M) begin
          tb_host_req back = env.host.request(HREQ_DIRTYEVICT, owned[i], 0, '0, '0, 0);
          env.wait_req(back);
        end
      end
      // A failed flip to device bias leaves the page host-biased, so the host reads it freely
      if (to_device) host_check_line(page_line(page, 20));
      expect_bias_faults_only(text);
      flip_ok(page, to_device, tenant);
      check_page_home(page);
      expect_bias_faults_only(text);
    end
    require_cover("flip_error_status", 3);
  endtask
endclass
