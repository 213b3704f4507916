// Flips queued behind range flushes, failed host writes and write-backs, corner-case checks

localparam int unsigned BEHIND_FLUSH_LINES = 16384;
localparam int unsigned BEHIND_FLUSH_DIRTY = 1024;
localparam int unsigned BEHIND_FLIP_LINES = 4096;
localparam int unsigned BEHIND_FLIP_DIRTY = 256;
localparam int unsigned BEHIND_POLL = 10;
localparam int unsigned BEHIND_LIMIT = 100000;

class tb_verif_tests extends tb_all_tests;
  // Snoops seen on the host ports, by page
  cycle_t snoop_first[longint unsigned];
  cycle_t snoop_last[longint unsigned];
  int unsigned snoop_count[longint unsigned];

  function new(tb_env env);
    super.new(env);
  endfunction

  task run_other(string name);
    case (name)
      "flip_behind_flush": flip_behind_flush();
      "flush_behind_flip": flush_behind_flip();
      "host_wrline_fill_err": host_wrline_fill_err();
      "wb_walk_err": wb_walk_err();
      "wb_err_overflow": wb_err_overflow();
      default: super.run_other(name);
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Helpers

  task watch_snoops();
    forever begin
      @(posedge env.sys.clk);
      if (!env.sys.rst_n) continue;
      foreach (env.host.ports[p]) begin
        if (env.host.ports[p].vif.tx_snp_valid === 1'b1) begin
          longint unsigned page = page_of(env.host.ports[p].vif.tx_snp_line);
          if (!snoop_first.exists(page)) begin
            snoop_first[page] = env.now;
            snoop_count[page] = 0;
          end
          snoop_last[page] = env.now;
          snoop_count[page]++;
        end
      end
    end
  endtask

  function int unsigned snoops_of(longint unsigned page);
    return snoop_count.exists(page) ? snoop_count[page] : 0;
  endfunction

  // Distinct lines of the range, away from the pages and lines already taken
  function void range_lines(line_t low, int unsigned span, int unsigned count,
                            ref bit taken[line_t], ref bit skip_pages[longint unsigned],
                            ref line_t lines[$]);
    while (count > 0) begin
      line_t line = low + line_t'(pick(span));
      if (taken.exists(line) || skip_pages.exists(page_of(line))) continue;
      taken[line] = 1;
      lines.push_back(line);
      count--;
    end
  endfunction

  // Random traffic goes to a few pages of the range that hold no quiet line, because a burst
  // reaches any line of the page it starts in
  function void traffic_pages(line_t low, int unsigned span, int unsigned pages,
                              ref bit skip_pages[longint unsigned],
                              ref bit traffic_page[longint unsigned]);
    while (traffic_page.size() < pages) begin
      longint unsigned page = page_of(low) + pick(span / LINES_PER_PAGE);
      if (skip_pages.exists(page)) continue;
      traffic_page[page] = 1;
    end
  endfunction

  task write_lines(line_t lines[$], int unsigned tenant);
    tb_axi_txn txns[$];
    foreach (lines[i]) begin
      txns.push_back(env.dev[i%NUM_DEV_PORTS].write_line(
                     lines[i], random_line(), '1, AXI_ID_W'(8 + i % 8), AXI_USER_W'(tenant)));
      if (txns.size() >= 64) begin
        env.wait_txn(txns[0]);
        void'(txns.pop_front());
      end
    end
    foreach (txns[i]) env.wait_txn(txns[i]);
  endtask

  task start_flush(line_t low, line_t high);
    env.apb.write(REG_FLUSH_LO, low);
    env.apb.write(REG_FLUSH_HI, high);
    env.apb.write(REG_FLUSH_CMD, 32'h1);
  endtask

  // Lines that hold their model value at their home in memory
  function void expect_at_home(line_t lines[$], string when);
    foreach (lines[i]) begin
      line_data_t want;
      tb_sparse_mem mem;
      longint unsigned mem_line;
      env.home_of(lines[i], mem, mem_line);
      if (!env.ctx.model.settled_value(lines[i], want)) begin
        tb_log::error($sformatf("%s: line %h has no single settled value", when, lines[i]));
        env.ctx.model.describe_line(lines[i]);
      end else begin
        tb_log::check(mem.peek(mem_line) == want, $sformatf(
                      "%s: line %h not at its home: memory %h, model %h",
                      when,
                      lines[i],
                      mem.peek(
                          mem_line
                      ),
                      want
                      ));
      end
    end
  endfunction

  // -------------------------------------------------------------------------

  // A long range flush runs when a software flip of a page inside the range and a host request
  // to a device-biased page outside it ask for flips. Both flips must wait for the flush, the
  // software flip first, since they share the probe engine and run one at a time.
  task flip_behind_flush();
    int unsigned flip_tenant = 3;
    int unsigned host_tenant = 6;
    line_t low = fresh_line() & ~line_t'(BEHIND_FLUSH_LINES - 1);
    line_t high = low + line_t'(BEHIND_FLUSH_LINES - 1);
    longint unsigned in_page = page_of(low) + 64 + pick(128);
    longint unsigned out_page = (page_of(
        low
    ) + BEHIND_FLUSH_LINES / LINES_PER_PAGE + 16 + pick(
        64
    )) % (64'd1 << PAGE_W);
    bit taken[line_t];
    bit skip_pages[longint unsigned];
    bit busy_pages[longint unsigned];
    line_t quiet[$];
    line_t traffic[$];
    line_t held[$];
    line_t every[$];
    line_t out_dirty[$];
    tb_axi_txn in_reads[$];
    line_t out_line = page_line(out_page, 9);
    tb_host_req out_req;
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] flip_status;
    logic [31:0] in_entry = remap_word(0, 1, 0, 0);
    logic [31:0] entry;
    cycle_t flush_start;
    cycle_t flush_busy_last = 0;
    cycle_t flush_clear_at = NEVER;
    cycle_t in_change;
    cycle_t out_change;
    int unsigned busy_polls = 0;
    int unsigned waited = 0;
    bit with_flips = !$test$plusargs("NO_FLIPS");
    bit with_traffic = !$test$plusargs("NO_TRAFFIC");
    bit page_traffic = $test$plusargs("PAGE_TRAFFIC");

    // Pages, and the lines of the range that stay quiet after their write
    skip_pages[in_page]  = 1;
    skip_pages[out_page] = 1;
    make_page(out_page, 1, 0);
    preload_page(in_page);
    preload_page(out_page);
    traffic_pages(low, BEHIND_FLUSH_LINES, 8, skip_pages, busy_pages);
    foreach (busy_pages[page])
      for (int i = 0; i < 6; i++) traffic.push_back(page_line(page, pick(64)));
    foreach (busy_pages[page]) skip_pages[page] = 1;
    range_lines(low, BEHIND_FLUSH_LINES, BEHIND_FLUSH_DIRTY, taken, skip_pages, quiet);
    foreach (quiet[i]) env.preload(quiet[i], random_line());
    foreach (traffic[i]) env.preload(traffic[i], random_line());
    for (int i = 0; i < 16; i++) traffic.push_back(fresh_line());
    page_lines(in_page, 0, 16, held);

    // The device works on lines the host never holds, the host on a part of them
    env.dev_set.lines = traffic;
    for (int i = 0; i < 8; i++) env.dev_set.lines.push_back(page_line(out_page, 16 + i));

    // With +PAGE_TRAFFIC random bursts also reach the flipped page, the lines the host holds
    // included, so snoops of the page no longer tell the drain apart
    if (page_traffic) begin
      for (int i = 32; i < 40; i++) env.dev_set.lines.push_back(page_line(in_page, i));
    end
    for (int i = 0; i < 24; i++) env.host_set.lines.push_back(traffic[2*i]);

    env.start();
    directed_mode();
    fork
      watch_snoops();
    join_none
    write_lines(quiet, 2);
    foreach (held[i]) begin
      host_take(held[i], i < 12 ? HREQ_RDOWN : HREQ_RDSHARED);
      if (i < 8) env.host.store(held[i], random_line(), chance(50) ? '1 : random_mask(), env.now);
    end
    page_lines(out_page, 1, 3, out_dirty);
    write_lines(out_dirty, 4);
    tb_log::check(snoops_of(in_page) == 0, "snoops of the flipped page before its flip");
    env.random_traffic(with_traffic);
    env.cycles(300);

    // The flush, then both flips while it runs
    flush_start = env.now;
    start_flush(low, high);
    env.cycles(30);
    env.apb.read(REG_STATUS, status);
    tb_log::check(status[STATUS_FLUSH_BUSY], $sformatf(
                  "flush of %0d lines with %0d dirty ended within 30 cycles, too short for this test",
                  BEHIND_FLUSH_LINES,
                  BEHIND_FLUSH_DIRTY
                  ));
    if (!with_flips) begin
      // Classification run: the same flush and traffic with no flip
      env.flush(low, high, 0, BEHIND_LIMIT);
      $display("flip_behind_flush: flush alone from %0d ended by %0d", flush_start, env.now);
      env.drain();
      expect_at_home(quiet, "after the flush alone");
      return;
    end
    start_flip(in_page, 1, flip_tenant);
    env.cycles(20);
    out_req = env.host.request(HREQ_RDSHARED, out_line, TENANT_W'(host_tenant), '0, '0, 1);

    // Device misses to the page wait for its flip; bursts of random traffic could reach the
    // lines the host holds, so these are single lines
    for (int i = 32; i < 40; i++) begin
      in_reads.push_back(env.dev[i%NUM_DEV_PORTS].read_line(page_line(in_page, i), 12, 1));
    end

    // FLIP_STATUS is read before STATUS, so a busy flush proves the flip was busy before it
    do begin
      env.apb.read(REG_FLIP_STATUS, flip_status);
      env.apb.read(REG_STATUS, status);
      if (status[STATUS_FLUSH_BUSY]) begin
        flush_busy_last = env.now;
        busy_polls++;
        tb_log::check(flip_status[FLIP_BUSY] && !flip_status[FLIP_DONE], $sformatf(
                      "FLIP_STATUS %h before cycle %0d, while the flush started at %0d was busy",
                      flip_status,
                      env.now,
                      flush_start
                      ));
      end else if (flush_clear_at == NEVER) begin
        flush_clear_at = env.now;
      end
      if (flush_clear_at != NEVER && !flip_status[FLIP_BUSY]) break;
      env.cycles(BEHIND_POLL);
      waited += BEHIND_POLL;
    end while (waited < BEHIND_LIMIT);
    env.ctx.bias.software_flip_ended(in_page, 1);
    env.wait_req(out_req, FLIP_LIMIT);
    foreach (in_reads[i]) env.wait_txn(in_reads[i]);
    $display(
        "flip_behind_flush: flush %0d..%0d (last busy %0d, %0d busy polls), in-page snoops %0d..%0d",
        flush_start, flush_clear_at, flush_busy_last, busy_polls, snoop_first.exists(in_page
        ) ? snoop_first[in_page] : 0, snoop_last.exists(in_page) ? snoop_last[in_page] : 0);

    // The flip waited for the flush, and each step came in the order given
    tb_log::check(busy_polls >= 3, $sformatf(
                  "the flush was seen busy %0d times after the flip started, so the flip never waited",
                  busy_polls
                  ));
    tb_log::check(flip_status == (32'h1 << FLIP_DONE), $sformatf(
                  "FLIP_STATUS %h after the flip, want DONE alone", flip_status));
    tb_log::check(flush_clear_at != NEVER, "flush never finished");
    tb_log::check(page_traffic || snoops_of(in_page) >= held.size(), $sformatf(
                  "%0d snoops of page %h, want one for each of the %0d lines the host held",
                  snoops_of(
                      in_page
                  ),
                  in_page,
                  held.size()
                  ));
    tb_log::check(page_traffic || snoop_first.exists(in_page
                  ) && snoop_first[in_page] > flush_busy_last, $sformatf(
                  "the flip drained page %h from cycle %0d while the flush was busy until %0d",
                  in_page,
                  snoop_first.exists(
                      in_page
                  ) ? snoop_first[in_page] : 0,
                  flush_busy_last
                  ));
    in_change = env.ctx.tiers.remap_change_at(in_page, flush_start, entry);
    tb_log::check(in_change != NEVER && in_change > flush_busy_last && entry == in_entry, $sformatf(
                  "page %h remap entry %h written at %0d, want %h after the flush (busy until %0d)",
                  in_page,
                  entry,
                  in_change,
                  in_entry,
                  flush_busy_last
                  ));
    out_change = env.ctx.tiers.remap_change_at(out_page, flush_start, entry);
    tb_log::check(out_change != NEVER && !entry[REMAP_BIAS] && out_change > flush_busy_last,
                  $sformatf(
                  "page %h remap entry %h written at %0d, want host bias after the flush (busy until %0d)",
                  out_page,
                  entry,
                  out_change,
                  flush_busy_last
                  ));
    tb_log::check(out_change > in_change, $sformatf(
                  "the host's flip of page %h wrote the table at %0d, before the earlier software flip at %0d",
                  out_page,
                  out_change,
                  in_change
                  ));
    tb_log::check(out_req.complete && !out_req.got_err && out_req.granted > out_change, $sformatf(
                  "host RdShared to the device-biased page granted at %0d, table written at %0d",
                  out_req.granted,
                  out_change
                  ));
    foreach (held[i]) begin
      tb_log::check(env.host.state_of(held[i]) == HOST_I, $sformatf(
                    "host still holds line %h after the flip to device bias", held[i]));
    end
    env.apb.read(REG_INT_STATUS, status);
    tb_log::check(status[INT_FLUSH_DONE], "FLUSH_DONE not set after the flush");
    env.apb.write(REG_INT_STATUS, 32'h1 << INT_FLUSH_DONE);
    expect_at_home(quiet, "after the flush");
    if (env.host.state_of(out_line) != HOST_I) env.host.load(out_line, env.now);
    host_release(out_line);

    // Everything read back
    env.drain();
    every = quiet;
    foreach (env.dev_set.lines[i]) every.push_back(env.dev_set.lines[i]);
    page_lines(in_page, 0, LINES_PER_PAGE, every);
    page_lines(out_page, 0, LINES_PER_PAGE, every);
    env.sweep(every);
    expect_bias_faults_only("end of flip_behind_flush", 1);
    check_bias_faults_seen("end of flip_behind_flush");
    require_cover("flip_host_answered_after_flip");
  endtask

  // A flush asked for while a flip drains its page is kept, with FLUSH_BUSY set, and runs after
  // the drain
  task flush_behind_flip();
    int unsigned flip_tenant = 5;
    longint unsigned page = fresh_page();
    line_t low;
    line_t high;
    bit taken[line_t];
    bit skip_pages[longint unsigned];
    bit busy_pages[longint unsigned];
    line_t quiet[$];
    line_t traffic[$];
    line_t held[$];
    line_t every[$];
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] flip_status;
    cycle_t flush_cmd_at;
    cycle_t first_write_back = NEVER;
    int unsigned written_back = 0;
    int unsigned waited = 0;
    bit flip_over = 0;
    bit flush_over = 0;

    do begin
      low = fresh_line() & ~line_t'(BEHIND_FLIP_LINES - 1);
    end while (page_of(
        low
    ) <= page && page < page_of(
        low
    ) + BEHIND_FLIP_LINES / LINES_PER_PAGE);
    high = low + line_t'(BEHIND_FLIP_LINES - 1);
    skip_pages[page] = 1;
    preload_page(page);
    traffic_pages(low, BEHIND_FLIP_LINES, 8, skip_pages, busy_pages);
    foreach (busy_pages[page])
      for (int i = 0; i < 4; i++) traffic.push_back(page_line(page, pick(64)));
    foreach (busy_pages[page]) skip_pages[page] = 1;
    range_lines(low, BEHIND_FLIP_LINES, BEHIND_FLIP_DIRTY, taken, skip_pages, quiet);
    foreach (quiet[i]) begin
      env.preload(quiet[i], random_line());
      env.ctx.ddr.watched[quiet[i]] = 1;
    end
    foreach (traffic[i]) env.preload(traffic[i], random_line());
    for (int i = 0; i < 16; i++) traffic.push_back(fresh_line());
    page_lines(page, 0, LINES_PER_PAGE, held);
    env.dev_set.lines = traffic;
    for (int i = 0; i < 16; i++) env.host_set.lines.push_back(traffic[2*i]);

    env.start();
    directed_mode();
    fork
      watch_snoops();
    join_none
    write_lines(quiet, 7);
    foreach (held[i]) begin
      host_take(held[i], HREQ_RDOWN);
      env.host.store(held[i], random_line(), chance(50) ? '1 : random_mask(), env.now);
    end
    env.random_traffic(1);
    env.cycles(300);

    // The flush is written as soon as the drain's first snoop is seen
    start_flip(page, 1, flip_tenant);
    while (!snoop_first.exists(
        page
    ) && waited < FLIP_LIMIT) begin
      env.cycles(1);
      waited++;
    end
    flush_cmd_at = env.now;
    start_flush(low, high);
    env.apb.read(REG_STATUS, status);
    tb_log::check(status[STATUS_FLUSH_BUSY], $sformatf(
                  "STATUS %h right after a FLUSH_CMD START written while a flip drains", status));
    waited = 0;
    do begin
      env.apb.read(REG_FLIP_STATUS, flip_status);
      env.apb.read(REG_STATUS, status);
      flip_over  = !flip_status[FLIP_BUSY];
      flush_over = !status[STATUS_FLUSH_BUSY];
      if (flip_over && flush_over) break;
      env.cycles(BEHIND_POLL);
      waited += BEHIND_POLL;
    end while (waited < BEHIND_LIMIT);
    env.ctx.bias.software_flip_ended(page, 1);
    tb_log::check(
        flip_over && flush_over, $sformatf(
        "FLIP_STATUS %h, STATUS %h %0d cycles after the flush command", flip_status, status, waited
        ));
    tb_log::check(flip_status == (32'h1 << FLIP_DONE), $sformatf(
                  "FLIP_STATUS %h after the flip, want DONE alone", flip_status));

    // Write-backs of the flush came after the drain's last snoop
    foreach (quiet[i]) begin
      cycle_t times[$];
      if (env.ctx.ddr.watched_writes.exists(quiet[i])) times = env.ctx.ddr.watched_writes[quiet[i]];
      foreach (times[k]) begin
        if (times[k] < flush_cmd_at) continue;
        written_back++;
        if (times[k] < first_write_back) first_write_back = times[k];
      end
    end
    $display(
        "flush_behind_flip: drain snoops %0d..%0d (%0d), flush written at %0d, first write-back %0d, %0d write-backs",
        snoop_first.exists(page) ? snoop_first[page] : 0, snoop_last.exists(page
        ) ? snoop_last[page] : 0, snoops_of(page), flush_cmd_at, first_write_back, written_back);
    tb_log::check(snoop_last.exists(page) && snoop_last[page] >= flush_cmd_at, $sformatf(
                  "the drain of page %h ended before the flush command at %0d, so nothing was tested",
                  page,
                  flush_cmd_at
                  ));
    tb_log::check(
        written_back >= BEHIND_FLIP_DIRTY / 2, $sformatf(
        "%0d of %0d dirty lines written back by the flush", written_back, BEHIND_FLIP_DIRTY));
    tb_log::check(snoop_last.exists(page) && first_write_back > snoop_last[page], $sformatf(
                  "the flush wrote back a line at %0d, before the drain's last snoop at %0d",
                  first_write_back,
                  snoop_last.exists(
                      page
                  ) ? snoop_last[page] : 0
                  ));
    tb_log::check(snoops_of(page) >= held.size(), $sformatf(
                  "%0d snoops of page %h, want one for each of the %0d lines the host held",
                  snoops_of(
                      page
                  ),
                  page,
                  held.size()
                  ));
    env.apb.read(REG_INT_STATUS, status);
    tb_log::check(status[INT_FLUSH_DONE], "FLUSH_DONE not set after the flush");
    env.apb.write(REG_INT_STATUS, 32'h1 << INT_FLUSH_DONE);
    expect_at_home(quiet, "after the flush behind the flip");

    env.drain();
    every = quiet;
    foreach (traffic[i]) every.push_back(traffic[i]);
    foreach (held[i]) every.push_back(held[i]);
    env.sweep(every);
    check_page_home(page);
    expect_bias_faults_only("end of flush_behind_flip", 1);
  endtask

  // Host WrLines whose fill or page bias read fails end with GO_ERR and write nothing. A partial
  // WrLine over a line the bank holds needs no fill and ends with Cmp.
  task host_wrline_fill_err();
    string kinds[5] = '{
        "partial, fill fails",
        "partial from S, fill fails",
        "full, table walk fails",
        "partial, table walk fails",
        "partial over a bank line, fill would fail"
    };
    int unsigned errors_seen = 0;
    env.start();
    directed_mode();
    for (int round = 0; round < 15; round++) begin
      int unsigned kind = round % 5;
      int unsigned tenant = pick(NUM_TENANTS);
      line_t line = fresh_line();
      longint unsigned page = page_of(line);
      longint unsigned table_line = env.ctx.tiers.remap_line(page);
      bit walk = kind == 2 || kind == 3;
      line_mask_t mask = kind == 2 ? '1 : random_mask() & ~line_mask_t'(1);
      string text = $sformatf("round %0d (%s)", round, kinds[kind]);
      line_data_t old_memory;
      tb_host_req req;
      tb_fault_t faults[$];
      int unsigned fills = 0;
      int unsigned walks = 0;

      env.preload(line, random_line());
      if (kind == 1) host_take(line, HREQ_RDSHARED);
      if (kind == 4) check_line(line, round % NUM_DEV_PORTS);
      old_memory = env.ctx.ddr.peek(line);
      if (walk) begin
        env.ctx.hbm.read_error[table_line] = 1;
        env.ctx.fail_pages[page] = 1;
      end else begin
        env.ctx.ddr.read_error[line] = 1;
        env.ctx.fail_lines[line] = 1;
      end

      req = env.host.request(HREQ_WRLINE, line, TENANT_W'(tenant), random_line(), mask, 0);
      env.wait_req(req);
      env.cycles(50);
      env.ctx.hbm.read_error.delete(table_line);
      env.ctx.ddr.read_error.delete(line);
      env.ctx.fail_pages.delete(page);
      env.ctx.fail_lines.delete(line);
      if (kind == 4) begin
        tb_log::check(req.complete && !req.got_err, {text, ": ended with GO_ERR"});
      end else begin
        tb_log::check(req.got_err, {text, ": ended with Cmp, want GO_ERR"});
        if (req.got_err) errors_seen++;
      end
      tb_log::check(env.host.state_of(line) == HOST_I, $sformatf(
                    "%s: host holds the line (%s)", text, env.host.state_of(line).name()));

      env.read_faults(faults);
      foreach (faults[i]) begin
        if (faults[i].kind == FLT_FILL_ERR && faults[i].line == line
            && faults[i].source == FSRC_BANK0 + bank_of(
                line
            ) && kind != 4) begin
          fills++;
        end else if (faults[i].kind == FLT_WALK_ERR && page_of(
                faults[i].line
            ) == page && faults[i].source == FSRC_REMAP && walk) begin
          walks++;
        end else begin
          tb_log::error($sformatf(
                        "%s: unexpected fault %s source %0d tenant %0d line %h",
                        text,
                        faults[i].kind.name(),
                        faults[i].source,
                        faults[i].tenant,
                        faults[i].line
                        ));
        end
      end
      tb_log::check(fills == (kind == 4 ? 0 : 1), $sformatf(
                    "%s: %0d FILL_ERR faults for the line", text, fills));
      tb_log::check(walk ? walks >= 1 : walks == 0, $sformatf(
                    "%s: %0d WALK_ERR faults for the page", text, walks));

      // Nothing of a failed WrLine reaches the bank or memory
      tb_log::check(env.ctx.ddr.peek(line) == old_memory, $sformatf(
                    "%s: memory line changed under the WrLine", text));
      check_line(line, (round + 1) % NUM_DEV_PORTS);
      host_check_line(line);
      check_written_back(line);
    end
    $display("host_wrline_fill_err: %0d WrLines ended with GO_ERR", errors_seen);
    require_cover("host_wrline_go_err", 12);
    expect_no_faults();
  endtask

  // Dirty write-backs of a page whose table walk fails are dropped with WB_ERR, and the lines
  // then read what memory holds. A flip first takes the page's translation out of every cache.
  task wb_walk_err();
    env.start();
    directed_mode();
    for (int round = 0; round < 6; round++) begin
      int unsigned tenant = 1 + pick(NUM_TENANTS - 1);
      longint unsigned page = fresh_page();
      longint unsigned table_line = env.ctx.tiers.remap_line(page);
      line_t dirty[$];
      line_t clean[$];
      line_data_t old_memory[$];
      int unsigned writes_before[$];
      bit lost[line_t];
      tb_fault_t faults[$];
      tb_axi_txn txns[$];
      int unsigned walks = 0;
      string text = $sformatf("round %0d (page in %s)", round, round % 2 == 1 ? "HBM" : "DDR5");

      make_page(page, 0, round % 2 == 1);
      preload_page(page);
      page_lines(page, 4 * round, 4, dirty);
      page_lines(page, 40, 2, clean);
      foreach (dirty[i]) begin
        txns.push_back(
            env.dev[i%NUM_DEV_PORTS].write_line(
            dirty[i], random_line(), i % 2 == 0 ? '1 : random_mask(), 3, AXI_USER_W'(tenant)));
      end
      foreach (txns[i]) env.wait_txn(txns[i]);
      foreach (clean[i]) check_line(clean[i], i);
      flip_ok(page, 1, tenant);

      // The table line fails while the page is flushed
      foreach (dirty[i]) begin
        tb_sparse_mem mem;
        longint unsigned mem_line;
        env.home_of(dirty[i], mem, mem_line);
        old_memory.push_back(mem.peek(mem_line));
        writes_before.push_back(mem.writes_of.exists(mem_line) ? mem.writes_of[mem_line] : 0);
      end
      env.ctx.hbm.read_error[table_line] = 1;
      env.ctx.fail_pages[page] = 1;
      env.flush(page_line(page, 0), page_line(page, LINES_PER_PAGE - 1), 0);
      env.cycles(100);
      env.ctx.hbm.read_error.delete(table_line);
      env.ctx.fail_pages.delete(page);

      env.read_faults(faults);
      foreach (faults[i]) begin
        bit is_dirty = 0;
        foreach (dirty[k]) if (faults[i].line == dirty[k]) is_dirty = 1;
        if (faults[i].kind == FLT_WB_ERR && is_dirty) begin
          tb_log::check(faults[i].source == FSRC_BANK0 + bank_of(faults[i].line
                        ) && faults[i].tenant == tenant, $sformatf(
                        "%s: WB_ERR of line %h from source %0d tenant %0d, want source %0d tenant %0d",
                        text,
                        faults[i].line,
                        faults[i].source,
                        faults[i].tenant,
                        FSRC_BANK0 + bank_of(
                            faults[i].line
                        ),
                        tenant
                        ));
          tb_log::check(!lost.exists(faults[i].line), $sformatf(
                        "%s: second WB_ERR for line %h", text, faults[i].line));
          lost[faults[i].line] = 1;
        end else if (faults[i].kind == FLT_WALK_ERR && page_of(
                faults[i].line
            ) == page && faults[i].source == FSRC_REMAP) begin
          walks++;
        end else begin
          tb_log::error($sformatf(
                        "%s: unexpected fault %s source %0d tenant %0d line %h",
                        text,
                        faults[i].kind.name(),
                        faults[i].source,
                        faults[i].tenant,
                        faults[i].line
                        ));
        end
      end
      tb_log::check(lost.size() == dirty.size(), $sformatf(
                    "%s: %0d WB_ERR faults for %0d dirty lines", text, lost.size(), dirty.size()));
      tb_log::check(walks >= 1, $sformatf("%s: no WALK_ERR for the page", text));

      // The write-backs never reached memory, and the lines now read what memory holds
      foreach (dirty[i]) begin
        tb_sparse_mem mem;
        longint unsigned mem_line;
        env.home_of(dirty[i], mem, mem_line);
        tb_log::check(mem.peek(mem_line) == old_memory[i] && (mem.writes_of.exists(mem_line
                      ) ? mem.writes_of[mem_line] : 0) == writes_before[i], $sformatf(
                      "%s: line %h was written to memory although its walk failed", text, dirty[i]
                      ));
        env.ctx.model.write_back_lost(dirty[i], mem.peek(mem_line));
        tb_log::count("wb_walk_err_lost");
      end
      foreach (dirty[i]) check_line(dirty[i], (i + 1) % NUM_DEV_PORTS);
      foreach (clean[i]) check_line(clean[i], i);
      check_page_home(page);
      expect_bias_faults_only(text, 1);
    end
  endtask
  // Dirty write-backs of a page whose table walk fails, while the fault queue is full of fill
  // errors of another page. Their WB_ERR is dropped and FAULT_OVERFLOW set, so the doubt on the
  // page must end with its dirty lines allowed any value they held before.
  task wb_err_overflow();
    env.start();
    directed_mode();
    for (int round = 0; round < 2; round++) begin
      int unsigned tenant = 1 + pick(NUM_TENANTS - 1);
      longint unsigned page = fresh_page();
      longint unsigned filler = fresh_page();
      longint unsigned table_line = env.ctx.tiers.remap_line(page);
      line_t dirty[$];
      line_t fills[$];
      line_data_t old_memory[$];
      tb_axi_txn txns[$];
      logic [APB_DATA_W-1:0] count;
      logic [APB_DATA_W-1:0] status;
      int unsigned popped_before = faults_seen.size();
      int unsigned overflows_before = overflow_seen.size();
      string text = $sformatf("round %0d", round);

      make_page(page, 0, 0);
      preload_page(page);
      preload_page(filler);
      page_lines(page, 8 * round, 4, dirty);
      foreach (dirty[i]) begin
        txns.push_back(env.dev[i%NUM_DEV_PORTS].write_line(
                       dirty[i], random_line(), '1, 3, AXI_USER_W'(tenant)));
      end
      foreach (txns[i]) env.wait_txn(txns[i]);
      flip_ok(page, 1, tenant);
      expect_bias_faults_only(text, 1);
      foreach (dirty[i]) old_memory.push_back(env.ctx.ddr.peek(dirty[i]));

      // Fill errors of the other page take every entry of the fault queue
      page_lines(filler, 0, FAULT_DEPTH, fills);
      foreach (fills[i]) begin
        env.ctx.ddr.read_error[fills[i]] = 1;
        env.ctx.fail_lines[fills[i]] = 1;
      end
      txns.delete();
      foreach (fills[i]) txns.push_back(env.dev[i%NUM_DEV_PORTS].read_line(fills[i], 1, 3));
      foreach (txns[i]) env.wait_txn(txns[i]);
      foreach (fills[i]) begin
        env.ctx.ddr.read_error.delete(fills[i]);
        env.ctx.fail_lines.delete(fills[i]);
      end
      env.cycles(20);
      env.apb.read(REG_FAULT_COUNT, count);
      env.apb.read(REG_INT_STATUS, status);
      tb_log::check(count[4:0] == FAULT_DEPTH && !status[INT_FAULT_OVERFLOW], $sformatf(
                    "%s: fault queue holds %0d entries with overflow %0d before the flush, want %0d and 0",
                    text, count[4:0], status[INT_FAULT_OVERFLOW], FAULT_DEPTH));

      // The page's table line fails while the page is flushed, as the random test does it
      doubt_page(page, 100);
      env.ctx.hbm.read_error[table_line] = 1;
      env.ctx.fail_pages[page] = 1;
      env.flush(page_line(page, 0), page_line(page, LINES_PER_PAGE - 1), 0);
      env.cycles(100);
      env.ctx.hbm.read_error.delete(table_line);
      env.ctx.fail_pages.delete(page);

      pop_faults();
      tb_log::check(overflow_seen.size() > overflows_before, {text, ": FAULT_OVERFLOW not set"});
      for (int i = popped_before; i < faults_seen.size(); i++) begin
        tb_log::check(faults_seen[i].kind == FLT_FILL_ERR && page_of(faults_seen[i].line) == filler,
                      $sformatf("%s: fault %s line %h, want only the filler's FILL_ERR", text,
                                faults_seen[i].kind.name(), faults_seen[i].line));
      end
      release_doubts(1);

      // The write-backs never reached memory, and the reads are judged by the model
      foreach (dirty[i]) begin
        tb_log::check(env.ctx.ddr.peek(dirty[i]) == old_memory[i], $sformatf(
                      "%s: line %h was written to memory although its walk failed", text,
                      dirty[i]));
        tb_log::count("wb_err_overflow_lost");
      end
      foreach (dirty[i]) check_line(dirty[i], (i + 1) % NUM_DEV_PORTS);
      expect_bias_faults_only(text, 1);
    end
    require_cover("wb_err_overflow_lost", 8);
  endtask
endclass
