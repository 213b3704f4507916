// Failed flips, flips that wait for tokens, parked host requests, eight copies, lost write-backs

localparam int unsigned FLIP_BOUND = 4096;
localparam int unsigned TOKEN_REFILL = 64 * 256;
localparam int unsigned COPIES_IN_FLIGHT = 8;

// One page operation as the memory models saw it, from its first copy read to the B of its last
// copy write
typedef struct {
  longint unsigned page;
  bit demotion;
  int unsigned tenant;
  cycle_t first;
  cycle_t last;
  cycle_t commit;
} tb_copy_span_t;

class tb_close_tests extends tb_verif_tests;

  function new(tb_env env);
    super.new(env);
  endfunction

  task run_other(string name);
    case (name)
      "flip_park_mshr": flip_park_mshr();
      "flip_token_wait": flip_token_wait();
      "flip_err_table_read": flip_err_host(0);
      "flip_err_table_write_host": flip_err_host(1);
      "flip_table_write_err": flip_table_write_err();
      "mig_eight_copies": mig_eight_copies();
      "wb_err_after_grant": wb_err_after_grant();
      "iso_victim_full": iso_victim(0);
      default: super.run_other(name);
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Helpers

  // Waits until every access and host request has ended, with one deadline for all of them
  task wait_all(tb_axi_txn txns[$], tb_host_req reqs[$], int unsigned limit, string text);
    int unsigned waited = 0;
    bit busy = 1;
    while (busy && waited < limit) begin
      busy = 0;
      foreach (txns[i]) if (!txns[i].done) busy = 1;
      foreach (reqs[i]) if (!reqs[i].complete) busy = 1;
      if (busy) begin
        env.cycles(1);
        waited++;
      end
    end
    foreach (txns[i]) begin
      if (!txns[i].done) begin
        string what;
        txns[i].describe(what);
        tb_log::error($sformatf("%s: %s not done %0d cycles on", text, what, waited));
      end
    end
    foreach (reqs[i]) begin
      if (!reqs[i].complete) begin
        tb_log::error($sformatf("%s: host %s line %h tenant %0d sent at %0d not answered %0d cycles on",
                                text, reqs[i].op.name(), reqs[i].line, reqs[i].tenant,
                                reqs[i].sent, waited));
      end
    end
  endtask

  function void expect_okay(tb_axi_txn txns[$], string text);
    foreach (txns[i]) begin
      foreach (txns[i].resp[j]) begin
        tb_log::check(txns[i].resp[j] == AXI_RESP_OKAY, $sformatf(
                      "%s: device %s of line %h answered %0d", text,
                      txns[i].write ? "write" : "read", txns[i].beats[0].line, txns[i].resp[j]));
      end
    end
  endfunction

  function void expect_granted(tb_host_req reqs[$], string text);
    foreach (reqs[i]) begin
      tb_log::check(reqs[i].complete && !reqs[i].got_err, $sformatf(
                    "%s: host %s line %h not answered, or answered GO_ERR", text,
                    reqs[i].op.name(), reqs[i].line));
    end
  endfunction

  // Reads the fault queue under traffic: HOST_BIAS is judged by the bias model, and every other
  // fault is an error
  task poll_faults(string text);
    tb_fault_t others[$];
    collect_bias_faults(others, 0);
    foreach (others[i]) begin
      tb_log::error($sformatf("%s: unexpected fault %s source %0d tenant %0d line %h", text,
                              others[i].kind.name(), others[i].source, others[i].tenant,
                              others[i].line));
    end
  endtask

  function line_t bank_line_of(longint unsigned page, logic [BANK_W-1:0] bank, int unsigned nth);
    int unsigned seen = 0;
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      if (bank_of(page_line(page, i)) != bank) continue;
      if (seen == nth) return page_line(page, i);
      seen++;
    end
    return page_line(page, 0);
  endfunction

  // A line nobody has touched, in the given bank, with its data preloaded
  function line_t fresh_bank_line(logic [BANK_W-1:0] bank);
    line_t line;
    do line = fresh_line(); while (bank_of(line) != bank);
    env.preload(line, random_line());
    return line;
  endfunction

  // Host copies of the lines are loaded against the model and then given back
  task host_settle(line_t lines[$]);
    foreach (lines[i]) begin
      if (env.host.state_of(lines[i]) != HOST_I) env.host.load(lines[i], env.now);
      host_release(lines[i]);
    end
  endtask

  // Random device and host traffic on a set of lines, with the fault queue read as it runs
  task page_traffic(line_t lines[$], int unsigned length, bit with_host, string text);
    int unsigned waited = 0;
    env.dev_set.lines = lines;
    env.host_set.lines = lines;
    env.host.request_percent = 10;
    foreach (env.dev[p]) env.dev[p].enabled = 1;
    env.host.enabled = with_host;
    while (waited < length) begin
      env.cycles(200);
      waited += 200;
      poll_faults(text);
    end
    env.drain();
    poll_faults(text);
    directed_mode();
  endtask

  // -------------------------------------------------------------------------

  // Design review case R2: two host reads of tenant T park on a device-biased page with T's two
  // MSHRs, a device read of T waits for an MSHR and reads of other tenants to its line are chained
  // behind it until the bank takes probes only. The flip's table write is held at the HBM port
  // until the queue is full, so the parked reads must go again after the wake.
  task flip_park_mshr();
    int unsigned tenant = 5;
    env.start();
    directed_mode();
    env.set_tenant(tenant, ISO_TREG_MSHR_MAX, 2);
    for (int round = 0; round < 4; round++) begin
      longint unsigned page = fresh_page();
      logic [BANK_W-1:0] bank = BANK_W'(pick(NUM_BANKS));
      longint unsigned table_line = env.ctx.tiers.remap_line(page);
      int unsigned table_port = hbm_port_of(table_line[FRAME_W+LINE_IN_PAGE_W-1:0]);
      line_t first = bank_line_of(page, bank, 3);
      line_t second = bank_line_of(page, bank, 9);
      line_t chained = fresh_bank_line(bank);
      tb_host_req reqs[$];
      tb_axi_txn txns[$];
      int unsigned waited = 0;
      string text = $sformatf("round %0d (bank %0d, page in %s)", round, bank,
                              round % 2 == 1 ? "HBM" : "DDR5");

      make_device_page(page, round % 2 == 1);
      preload_page(page);

      // Both host reads park once the flip has drained and waits for its table write
      env.hbm[table_port].hold_writes = 1;
      reqs.push_back(env.host.request(HREQ_RDSHARED, first, TENANT_W'(tenant), '0, '0, 0));
      reqs.push_back(env.host.request(HREQ_RDSHARED, second, TENANT_W'(tenant), '0, '0, 0));
      while (!env.hbm[table_port].held_aw_since.exists(table_line) && waited < FLIP_LIMIT) begin
        env.cycles(1);
        waited++;
      end
      if (env.hbm[table_port].held_aw_since.exists(table_line)) begin
        tb_log::count("flip_park_mshr_write_held");
      end else begin
        tb_log::error($sformatf("%s: the flip asked for by the host reads never wrote the table",
                                text));
      end

      // T's read waits for an MSHR, and 36 reads of other tenants chain behind it
      txns.push_back(env.dev[0].read_line(chained, 1, AXI_USER_W'(tenant)));
      env.cycles(30);
      for (int k = 0; k < 36; k++) begin
        txns.push_back(env.dev[k%NUM_DEV_PORTS].read_line(
                       chained, AXI_ID_W'(8 + k), AXI_USER_W'(8 + k % 4)));
      end
      env.cycles(400);
      $display("flip_park_mshr %s: table write held since %0d, released at %0d", text,
               env.hbm[table_port].held_aw_since.exists(table_line) ?
               env.hbm[table_port].held_aw_since[table_line] : 0, env.now);
      env.hbm[table_port].hold_writes = 0;
      env.hbm[table_port].held_aw_since.delete(table_line);

      wait_all(txns, reqs, FLIP_LIMIT, text);
      expect_okay(txns, text);
      expect_granted(reqs, text);
      tb_log::check(!env.ctx.bias.device_biased(page) && !env.ctx.tiers.remap_entry(page)
                    [REMAP_BIAS], $sformatf("%s: page %h still device-biased", text, page));
      expect_bias_faults_only(text);
      check_bias_faults_seen(text);

      host_settle('{first, second});
      check_line(chained, 1);
      check_line(first, 2);
      check_line(second, 3);
      check_page_home(page);
    end
    require_cover("flip_park_mshr_write_held", 4);
    expect_bias_faults_only("end of flip_park_mshr");
  endtask

  // Design review case R4: tenant A's migration bucket is empty at MIG_RATE 1 while its host
  // requests to device-biased pages wait for flips. Tenant B's flips and B's device reads in the
  // same bank must each end within the specification's bound.
  task flip_token_wait();
    int unsigned slow = 5;
    int unsigned quick = 6;
    int unsigned reader = 7;
    logic [BANK_W-1:0] bank = BANK_W'(pick(NUM_BANKS));
    logic [BANK_W-1:0] other_bank;
    longint unsigned first_page = fresh_page();
    longint unsigned slow_pages[2];
    longint unsigned quick_pages[4];
    line_t slow_lines[$];
    int unsigned per_port[NUM_HOST_PORTS];
    tb_host_req first_req;
    tb_host_req slow_reqs[$];
    tb_axi_txn chained[$];
    cycle_t first_sent;
    cycle_t slow_writes[$];
    bit quick_done = 0;
    bit reads_done = 0;
    int unsigned read_count = 0;
    int unsigned read_issued = 0;
    longint unsigned read_sum = 0;
    cycle_t read_worst = 0;
    cycle_t deadline;
    string text = "flip_token_wait";

    other_bank = bank + 1;
    env.start();
    directed_mode();
    env.set_tenant(slow, TREG_MIG_RATE, 1);
    env.set_tenant(slow, TREG_MIG_DEPTH, 64);
    make_device_page(first_page, 0);
    preload_page(first_page);
    foreach (slow_pages[k]) begin
      slow_pages[k] = fresh_page();
      make_device_page(slow_pages[k], 0);
      preload_page(slow_pages[k]);
    end
    foreach (quick_pages[k]) begin
      quick_pages[k] = fresh_page();
      make_device_page(quick_pages[k], k >= 2);
      preload_page(quick_pages[k]);
    end

    // Lines of A's pages in the bank, at most 12 per host port, so that B keeps request credits
    foreach (slow_pages[k]) begin
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        line_t line = page_line(slow_pages[k], i);
        if (bank_of(line) != bank || per_port[host_port_of(line)] >= 12) continue;
        per_port[host_port_of(line)]++;
        slow_lines.push_back(line);
      end
    end
    env.sweep(slow_lines, reader);

    // A's first flip spends its bucket
    first_req = env.host.request(HREQ_RDSHARED, page_line(first_page, 0), TENANT_W'(slow), '0, '0,
                                 0);
    env.wait_req(first_req, FLIP_LIMIT);
    expect_granted('{first_req}, {text, ": first flip of the slow tenant"});
    first_sent = first_req.sent;
    host_settle('{page_line(first_page, 0)});
    poll_faults(text);

    // A's host requests hit device-biased lines of the bank, a few at a time so that the fault
    // queue is read before it fills, and device reads of some of those lines follow them
    foreach (slow_lines[i]) begin
      slow_reqs.push_back(env.host.request(HREQ_RDSHARED, slow_lines[i], TENANT_W'(slow), '0, '0,
                                           0));
      env.cycles(8);
      if (i % 4 == 3) poll_faults(text);
    end
    for (int i = 0; i < 6 && i < slow_lines.size(); i++) begin
      chained.push_back(env.dev[2+i%2].read_line(slow_lines[i], AXI_ID_W'(i), AXI_USER_W'(reader)));
    end
    env.cycles(200);
    poll_faults(text);
    $display("%s: slow tenant %0d, %0d host requests in bank %0d, first flip asked at %0d", text,
             slow, slow_lines.size(), bank, first_sent);

    fork
      // B's flips, asked for by B's host requests in the bank and in another bank
      begin
        foreach (quick_pages[k]) begin
          line_t line = bank_line_of(quick_pages[k], k % 2 == 0 ? bank : other_bank, k);
          tb_host_req req = env.host.request(HREQ_RDSHARED, line, TENANT_W'(quick), '0, '0, 0);
          cycle_t written;
          logic [31:0] entry;
          int unsigned waited = 0;
          while (!req.complete && waited < 4 * FLIP_BOUND) begin
            env.cycles(1);
            waited++;
          end
          written = env.ctx.tiers.remap_change_at(quick_pages[k], req.sent, entry);
          $display(
              "%s: quick flip %0d of page %h (bank %0d) asked at %0d, table write %0d cycles later, %s %0d cycles later",
              text, k, quick_pages[k], bank_of(line), req.sent,
              written == NEVER ? -1 : longint'(written - req.sent),
              req.complete ? "answered" : "not answered", waited);
          tb_log::check(written != NEVER && written - req.sent <= FLIP_BOUND, $sformatf(
                        "%s: flip of page %h asked for by tenant %0d at %0d has no table write within %0d cycles",
                        text, quick_pages[k], quick, req.sent, FLIP_BOUND));
          if (!req.complete) env.wait_req(req, FLIP_LIMIT);
          expect_granted('{req}, text);
          host_settle('{line});
          env.cycles(1000);
        end
        quick_done = 1;
      end

      // B's device reads in the bank, four open on each of two ports, new lines and repeats
      begin
        tb_axi_txn open[$];
        cycle_t queued[$];
        line_t seen[$];
        while (!quick_done || open.size() > 0) begin
          for (int i = open.size() - 1; i >= 0; i--) begin
            if (!open[i].done) continue;
            read_count++;
            read_sum += open[i].finish - queued[i];
            if (open[i].finish - queued[i] > read_worst) read_worst = open[i].finish - queued[i];
            tb_log::check(open[i].finish - queued[i] <= FLIP_BOUND, $sformatf(
                          "%s: device read of tenant %0d line %h queued at %0d took %0d cycles",
                          text, quick, open[i].beats[0].line, queued[i],
                          open[i].finish - queued[i]));
            open.delete(i);
            queued.delete(i);
          end
          while (!quick_done && open.size() < 8) begin
            line_t line = seen.size() > 8 && chance(50) ? seen[pick(seen.size())] :
                fresh_bank_line(bank);
            seen.push_back(line);
            open.push_back(env.dev[read_issued%2].read_line(line, AXI_ID_W'(16 + read_issued % 40),
                                                            AXI_USER_W'(quick)));
            read_issued++;
            queued.push_back(env.now);
          end
          env.cycles(1);
        end
        reads_done = 1;
      end

      // Only this branch uses the APB port
      begin
        while (!quick_done || !reads_done) begin
          env.cycles(200);
          poll_faults(text);
        end
      end
    join
    $display("%s: %0d device reads of tenant %0d in bank %0d, mean %0.1f cycles, worst %0d", text,
             read_count, quick, bank, read_count == 0 ? 0.0 : real'(read_sum) / real'(read_count),
             read_worst);

    // A's requests are answered once its bucket has refilled for each of its two flips
    deadline = first_sent + 2 * TOKEN_REFILL + 8192;
    while (env.now < deadline) begin
      bit busy = 0;
      foreach (slow_reqs[i]) if (!slow_reqs[i].complete) busy = 1;
      foreach (chained[i]) if (!chained[i].done) busy = 1;
      if (!busy) break;
      env.cycles(200);
      poll_faults(text);
    end
    wait_all(chained, slow_reqs, 1, {text, ": slow tenant"});
    expect_granted(slow_reqs, {text, ": slow tenant"});
    expect_okay(chained, text);
    foreach (slow_pages[k]) begin
      logic [31:0] entry;
      cycle_t written = env.ctx.tiers.remap_change_at(slow_pages[k], first_sent, entry);
      if (written != NEVER) slow_writes.push_back(written);
      $display("%s: slow flip of page %h written %0d cycles after the first request", text,
               slow_pages[k], written == NEVER ? -1 : longint'(written - first_sent));
    end
    slow_writes.sort();
    foreach (slow_writes[k]) begin
      tb_log::check(slow_writes[k] + 256 >= first_sent + (k + 1) * TOKEN_REFILL, $sformatf(
                    "%s: flip %0d of the slow tenant wrote the table %0d cycles after its first flip was asked for, before its bucket could hold 64 tokens",
                    text, k + 1, slow_writes[k] - first_sent));
    end
    tb_log::check(slow_writes.size() == 2, $sformatf("%s: %0d of the slow tenant's two pages flipped",
                                                     text, slow_writes.size()));

    host_settle(slow_lines);
    poll_faults(text);
    check_bias_faults_seen(text);
    check_page_home(first_page);
    foreach (slow_pages[k]) check_page_home(slow_pages[k]);
    foreach (quick_pages[k]) check_page_home(quick_pages[k]);
    expect_bias_faults_only("end of flip_token_wait", 1);
  endtask

  // Design review cases R5 and R6 at the top: a flip to host bias asked for by a host request
  // whose table read or table write fails. The request gets one GO_ERR, and every other request
  // that waited goes on under device bias.
  task flip_err_host(bit write_fails);
    akm_hreq_e ops[3] = '{HREQ_RDSHARED, HREQ_RDOWN, HREQ_WRLINE};
    string kind = write_fails ? "table write" : "table read";
    env.start();
    directed_mode();
    for (int round = 0; round < 6; round++) begin
      int unsigned tenant = 1 + round;
      int unsigned other = 10 + round % 4;
      longint unsigned page = fresh_page();
      longint unsigned table_line = env.ctx.tiers.remap_line(page);
      line_t line = page_line(page, 5 + round);
      line_t waiting = page_line(page, 40 + round);
      line_t later = page_line(page, 20 + round);
      akm_hreq_e op = ops[round%3];
      logic [31:0] entry_before;
      int unsigned bias_before;
      int unsigned table_reads;
      int unsigned flip_errors = 0;
      tb_fault_t others[$];
      tb_host_req req;
      tb_host_req again;
      tb_axi_txn during;
      bit during_failed;
      string text = $sformatf("round %0d: host %s, %s error, page in %s", round, op.name(), kind,
                              round % 2 == 1 ? "HBM" : "DDR5");

      make_device_page(page, round % 2 == 1);
      preload_page(page);

      // The bank holds the line with its device bias, and the page's translation is cached
      check_line(line, round % NUM_DEV_PORTS);
      check_line(later, (round + 1) % NUM_DEV_PORTS);
      entry_before = env.ctx.tiers.remap_entry(page);
      bias_before = host_bias_faults();
      table_reads = env.ctx.hbm.reads_of.exists(table_line) ? env.ctx.hbm.reads_of[table_line] : 0;

      if (write_fails) env.ctx.hbm.write_error[table_line] = 1;
      else env.ctx.hbm.read_error[table_line] = 1;
      env.ctx.fail_pages[page] = 1;
      req = env.host.request(op, line, TENANT_W'(tenant), random_line(), random_mask(), 0);
      env.cycles(6);
      during = env.dev[(round + 2) % NUM_DEV_PORTS].read_line(waiting, 2, AXI_USER_W'(other));
      env.wait_req(req, FLIP_LIMIT);
      env.wait_txn(during, FLIP_LIMIT);
      env.ctx.hbm.write_error.delete(table_line);
      env.ctx.hbm.read_error.delete(table_line);
      env.ctx.fail_pages.delete(page);

      tb_log::check((env.ctx.hbm.reads_of.exists(table_line) ? env.ctx.hbm.reads_of[table_line] : 0)
                    > table_reads, $sformatf(
                    "%s: the remap table line %h was not read after the host request", text,
                    table_line));
      tb_log::check(req.complete && req.got_err, $sformatf(
                    "%s: the request %s, want one GO_ERR", text,
                    !req.complete ? "was not answered" : "was granted"));
      if (req.got_err) tb_log::count("flip_err_host_go_err");
      during_failed = during.done && during.resp.size() > 0 && during.resp[0] == AXI_RESP_SLVERR;
      tb_log::check(during.done && during.resp.size() == 1 && during.resp[0] != AXI_RESP_DECERR,
                    $sformatf("%s: device read of line %h under the flip did not end", text,
                              waiting));
      tb_log::check(env.ctx.tiers.remap_entry(page) == entry_before, $sformatf(
                    "%s: remap entry %h, was %h", text, env.ctx.tiers.remap_entry(page),
                    entry_before));

      // One HOST_BIAS, one FLIP_ERR, and fill faults only for the device read if its walk failed
      collect_bias_faults(others, 1);
      foreach (others[i]) begin
        if (others[i].kind == FLT_FLIP_ERR && others[i].source == FSRC_MIG
            && others[i].tenant == tenant && others[i].line == page_line(page, 0)) begin
          flip_errors++;
        end else if (!write_fails && during_failed
                     && (others[i].kind == FLT_WALK_ERR || others[i].kind == FLT_FILL_ERR)) begin
          tb_log::count("flip_err_host_read_walk_failed");
        end else begin
          tb_log::error($sformatf("%s: unexpected fault %s source %0d tenant %0d line %h", text,
                                  others[i].kind.name(), others[i].source, others[i].tenant,
                                  others[i].line));
        end
      end
      tb_log::check(flip_errors == 1, $sformatf(
                    "%s: %0d FLIP_ERR faults from source %0d with tenant %0d and line %h, want one",
                    text, flip_errors, FSRC_MIG, tenant, page_line(page, 0)));
      tb_log::check(host_bias_faults() - bias_before == 1, $sformatf(
                    "%s: %0d HOST_BIAS faults, want one", text, host_bias_faults() - bias_before));
      env.ctx.bias.flip_failed(page, 0);
      check_bias_faults_seen(text);

      // The page is still device-biased: device traffic needs no snoop, and a new host request
      // flips it
      check_line(line, 0);
      check_line(waiting, 1);
      begin
        tb_axi_txn txn = env.dev[2].write_line(later, random_line(), random_mask(), 3,
                                               AXI_USER_W'(other));
        env.wait_txn(txn);
        expect_okay('{txn}, text);
      end
      again = env.host.request(HREQ_RDSHARED, later, TENANT_W'(other), '0, '0, 0);
      env.wait_req(again, FLIP_LIMIT);
      expect_granted('{again}, {text, ": host read after the failed flip"});
      expect_bias_faults_only(text);
      check_bias_faults_seen(text);
      host_settle('{later});
      check_line(later, 3);
      host_check_line(line);
      check_page_home(page);
    end
    require_cover("flip_err_host_go_err", 6);
    expect_bias_faults_only({"end of flip_err_", write_fails ? "table_write_host" : "table_read"});
  endtask

  // Design review case R6: a flip whose table write fails, in both directions, with bank copies
  // of the page marked by its drain. The bias model, the host-exclusive check and the scoreboard
  // run through the flip and through later host and device traffic to the page.
  task flip_table_write_err();
    int unsigned tenant = 12;
    env.start();
    directed_mode();
    for (int round = 0; round < 4; round++) begin
      bit to_device = round % 2 == 1;
      longint unsigned page = fresh_page();
      longint unsigned table_line = env.ctx.tiers.remap_line(page);
      line_t held[$];
      line_t banked[$];
      line_t traffic[$];
      logic [31:0] entry_before;
      logic [APB_DATA_W-1:0] status;
      tb_fault_t others[$];
      tb_axi_txn txns[$];
      tb_host_req reqs[$];
      int unsigned flip_errors = 0;
      string text = $sformatf("round %0d: flip to %s bias, table write fails, page in %s", round,
                              bias_name(to_device), round >= 2 ? "HBM" : "DDR5");

      make_page(page, !to_device, round >= 2);
      preload_page(page);
      page_lines(page, 0, 8, held);
      page_lines(page, 16, 8, banked);
      page_lines(page, 0, 32, traffic);

      // Bank copies: modified and exclusive. Host copies only on a host-biased page.
      foreach (banked[i]) begin
        if (i < 5) begin
          txns.push_back(env.dev[i%NUM_DEV_PORTS].write_line(
                         banked[i], random_line(), random_mask(), 3, AXI_USER_W'(tenant)));
        end else begin
          txns.push_back(env.dev[i%NUM_DEV_PORTS].read_line(banked[i], 4, AXI_USER_W'(tenant)));
        end
      end
      foreach (txns[i]) env.wait_txn(txns[i]);
      txns.delete();
      if (to_device) begin
        foreach (held[i]) begin
          host_take(held[i], i < 6 ? HREQ_RDOWN : HREQ_RDSHARED);
          if (i < 4) env.host.store(held[i], random_line(), random_mask(), env.now);
        end
      end

      // The flip, with its table write failing
      entry_before = env.ctx.tiers.remap_entry(page);
      env.ctx.hbm.write_error[table_line] = 1;
      start_flip(page, to_device, tenant);
      wait_flip(page, to_device, status);
      env.ctx.hbm.write_error.delete(table_line);
      tb_log::check(status == (32'h1 << FLIP_ERROR) || status == (32'h3 << FLIP_DONE), $sformatf(
                    "%s: FLIP_STATUS %h, want ERROR", text, status));
      tb_log::check(env.ctx.tiers.remap_entry(page) == entry_before, $sformatf(
                    "%s: remap entry %h, was %h", text, env.ctx.tiers.remap_entry(page),
                    entry_before));
      collect_bias_faults(others, 1);
      foreach (others[i]) begin
        if (others[i].kind == FLT_FLIP_ERR && others[i].source == FSRC_MIG
            && others[i].tenant == tenant) begin
          flip_errors++;
        end else begin
          tb_log::error($sformatf("%s: unexpected fault %s source %0d tenant %0d line %h", text,
                                  others[i].kind.name(), others[i].source, others[i].tenant,
                                  others[i].line));
        end
      end
      tb_log::check(flip_errors == 1, $sformatf("%s: %0d FLIP_ERR faults, want one", text,
                                                flip_errors));

      // Directed accesses to the lines the drain marked: host reads and ownership, and device
      // writes over them
      foreach (banked[i]) begin
        reqs.push_back(env.host.request(i % 3 == 0 ? HREQ_RDOWN : HREQ_RDSHARED, banked[i],
                                        TENANT_W'(tenant), '0, '0, 0));
      end
      wait_all(txns, reqs, FLIP_LIMIT, text);
      expect_granted(reqs, text);
      foreach (banked[i]) begin
        if (env.host.state_of(banked[i]) == HOST_E) begin
          env.host.store(banked[i], random_line(), random_mask(), env.now);
        end
        if (env.host.state_of(banked[i]) != HOST_I) env.host.load(banked[i], env.now);
      end
      foreach (banked[i]) begin
        txns.push_back(env.dev[i%NUM_DEV_PORTS].write_line(
                       banked[i], random_line(), random_mask(), 5, AXI_USER_W'(tenant)));
      end
      foreach (held[i]) txns.push_back(env.dev[i%NUM_DEV_PORTS].read_line(held[i], 6,
                                                                        AXI_USER_W'(tenant)));
      reqs.delete();
      wait_all(txns, reqs, FLIP_LIMIT, text);
      expect_okay(txns, text);
      poll_faults(text);
      foreach (banked[i]) begin
        tb_log::check(env.host.state_of(banked[i]) == HOST_I, $sformatf(
                      "%s: host still holds line %h after a device write", text, banked[i]));
      end

      // Random traffic from both sides on the page
      page_traffic(traffic, 3000, 1, text);
      host_settle(traffic);
      check_bias_faults_seen(text);
      traffic.delete();
      page_lines(page, 0, LINES_PER_PAGE, traffic);
      env.sweep(traffic);
      check_page_home(page);
      tb_log::count("flip_table_write_err_round");
    end
    require_cover("flip_table_write_err_round", 4);
    expect_bias_faults_only("end of flip_table_write_err");
  endtask

  // -------------------------------------------------------------------------
  // Eight copies in flight

  // First and last copy access of one operation, from the watched lines of the memory models
  function void copy_span(ref tb_copy_span_t span, input tb_sparse_mem source,
                          input longint unsigned source_first, input tb_sparse_mem target,
                          input longint unsigned target_first, input cycle_t since);
    span.first = NEVER;
    span.last  = 0;
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      cycle_t reads[$];
      cycle_t writes[$];
      if (source.watched_reads.exists(source_first + i)) reads = source.watched_reads[source_first + i];
      if (target.watched_acks.exists(target_first + i)) writes = target.watched_acks[target_first + i];
      foreach (reads[k]) begin
        if (reads[k] >= since && reads[k] <= span.commit && reads[k] < span.first) span.first = reads[k];
      end
      foreach (writes[k]) begin
        if (writes[k] >= since && writes[k] <= span.commit && writes[k] > span.last) span.last = writes[k];
      end
    end
  endfunction

  // Seven promotions of two tenants (four and three, under the four-per-tenant cap) and one
  // demotion start together. From the first copy read to the B of the last copy write of each,
  // the memory models must see eight operations at one time.
  task mig_eight_copies();
    int unsigned first_tenant = 4;
    int unsigned second_tenant = 8;
    int unsigned owner = 11;
    int unsigned frames = 12;
    int unsigned threshold = 4;
    longint unsigned victim_frame = RESET_FRAME_FIRST + frames - 1;
    longint unsigned victim_page = fresh_page();
    longint unsigned pages[$];
    int unsigned tenant_of[$];
    bit checked[longint unsigned];
    tb_copy_span_t spans[$];
    cycle_t enabled_at;
    int unsigned waited = 0;
    int unsigned most = 0;
    cycle_t most_at = 0;
    logic [APB_DATA_W-1:0] dropped;

    // DDR5 is slow and HBM quick, so that a copy lasts far longer than the table accesses that
    // start an operation, which the engine may make one operation at a time
    foreach (env.hbm[p]) begin
      env.hbm[p].latency_min = 20;
      env.hbm[p].latency_max = 40;
    end
    foreach (env.ddr[p]) begin
      env.ddr[p].latency_min = 1500;
      env.ddr[p].latency_max = 2000;
    end

    // The page the hand demotes, placed by software before the reset
    preload_page(victim_page);
    env.ctx.tiers.place_page(victim_page, victim_frame, owner, 0, env.ctx.ddr);
    env.start_tiered(RESET_FRAME_FIRST, frames);
    directed_mode();
    expect_free_frames(frames - 1, "after the rebuild with one frame held");
    tier_config(threshold, 0, 0, frames, 0);
    env.set_tenant(owner, TREG_HOT_THRESHOLD, 0);
    env.set_tenant(owner, TREG_FRAME_QUOTA, 1);
    env.set_tenant(first_tenant, TREG_FRAME_QUOTA, 4);
    env.set_tenant(first_tenant, TREG_FRAME_MIN, 4);
    env.set_tenant(second_tenant, TREG_FRAME_QUOTA, 3);
    env.set_tenant(second_tenant, TREG_FRAME_MIN, 3);

    // Seven candidates wait while promotion is off
    for (int k = 0; k < 7; k++) begin
      longint unsigned page = fresh_page();
      preload_page(page);
      pages.push_back(page);
      tenant_of.push_back(k < 4 ? first_tenant : second_tenant);
    end
    watch_page(victim_page);
    watch_frame(victim_frame);
    foreach (pages[k]) watch_page(pages[k]);
    for (int f = 0; f < frames; f++) watch_frame(RESET_FRAME_FIRST + f);
    begin
      line_t first_lines[$];
      line_t second_lines[$];
      foreach (pages[k]) begin
        if (k < 4) page_lines(pages[k], 0, threshold + 1, first_lines);
        else page_lines(pages[k], 0, threshold + 1, second_lines);
      end
      env.sweep(first_lines, first_tenant);
      env.sweep(second_lines, second_tenant);
    end
    env.cycles(300);
    read_reg(REG_DROPPED_CANDIDATES, dropped);
    tb_log::check(dropped == 0, $sformatf("%0d candidates dropped before promotion was enabled",
                                          dropped));

    // Everything starts at once; each page is read back as soon as its commit is seen
    enabled_at = env.now;
    env.apb.write(REG_TIER_CTRL, TIER_PROMOTE | TIER_DEMOTE);
    while (checked.size() < 8 && waited < 100000) begin
      logic [31:0] entry;
      bit any = 0;
      foreach (pages[k]) begin
        if (checked.exists(pages[k])) continue;
        if (env.ctx.tiers.remap_change_at(pages[k], enabled_at, entry) == NEVER) continue;
        touch(pages[k], 0, LINES_PER_PAGE, tenant_of[k]);
        checked[pages[k]] = 1;
        any = 1;
      end
      if (!checked.exists(victim_page)
          && env.ctx.tiers.remap_change_at(victim_page, enabled_at, entry) != NEVER) begin
        touch(victim_page, 0, LINES_PER_PAGE, owner);
        checked[victim_page] = 1;
        any = 1;
      end
      if (!any) begin
        env.cycles(10);
        waited += 10;
      end
    end
    env.wait_memory_quiet(500);
    env.apb.write(REG_TIER_CTRL, 0);
    tb_log::check(checked.size() == 8, $sformatf(
                  "%0d of the seven promotions and one demotion committed within %0d cycles",
                  checked.size(), waited));

    // Spans of every operation, from the memory models
    foreach (pages[k]) begin
      tb_copy_span_t span;
      longint unsigned frame;
      logic [31:0] entry;
      span.page = pages[k];
      span.demotion = 0;
      span.tenant = tenant_of[k];
      span.commit = env.ctx.tiers.remap_change_at(pages[k], enabled_at, entry);
      if (span.commit == NEVER || env.ctx.tiers.frame_take_at(pages[k], enabled_at, frame) == NEVER)
        continue;
      copy_span(span, env.ctx.ddr, page_line(pages[k], 0), env.ctx.hbm,
                frame << LINE_IN_PAGE_W, enabled_at);
      spans.push_back(span);
    end
    begin
      tb_copy_span_t span;
      logic [31:0] entry;
      span.page = victim_page;
      span.demotion = 1;
      span.tenant = owner;
      span.commit = env.ctx.tiers.remap_change_at(victim_page, enabled_at, entry);
      if (span.commit != NEVER) begin
        copy_span(span, env.ctx.hbm, victim_frame << LINE_IN_PAGE_W, env.ctx.ddr,
                  page_line(victim_page, 0), enabled_at);
        spans.push_back(span);
      end
    end
    foreach (spans[i]) begin
      $display("mig_eight_copies: %s of page %h (tenant %0d): first copy read %0d, last copy write answered %0d, commit %0d",
               spans[i].demotion ? "demotion" : "promotion", spans[i].page, spans[i].tenant,
               spans[i].first, spans[i].last, spans[i].commit);
      tb_log::check(spans[i].first != NEVER && spans[i].last >= spans[i].first, $sformatf(
                    "page %h: no copy traffic seen before its commit", spans[i].page));
    end

    // Most operations in flight at one time, counted at every span's start
    foreach (spans[i]) begin
      int unsigned count = 0;
      foreach (spans[j]) begin
        if (spans[j].first <= spans[i].first && spans[j].last >= spans[i].first) count++;
      end
      if (count > most) begin
        most = count;
        most_at = spans[i].first;
      end
    end
    $display("mig_eight_copies copies_in_flight=%0d (at cycle %0d, target %0d)", most, most_at,
             COPIES_IN_FLIGHT);
    tb_log::check(most >= COPIES_IN_FLIGHT, $sformatf(
                  "at most %0d page copies in flight at once, want %0d", most, COPIES_IN_FLIGHT));

    foreach (pages[k]) check_page_home(pages[k]);
    check_page_home(victim_page);
    env.ctx.tiers.check_at_rest("end of mig_eight_copies");
    check_migration_counters();
    expect_no_faults();
  endtask

  // -------------------------------------------------------------------------

  // Design review case T6: a host RdOwn is granted over a dirty bank line, and the write-back
  // of that line then fails, because its page's table line cannot be read (+WB_FAIL=walk) or its
  // memory write is answered SLVERR (+WB_FAIL=write). Later reads of the line, from the host's own
  // copy as well, must return what memory holds.
  task wb_err_after_grant();
    string mode = "walk";
    bit walk;
    int unsigned granted = 0;
    void'($value$plusargs("WB_FAIL=%s", mode));
    if (mode != "walk" && mode != "write") begin
      tb_log::error($sformatf("+WB_FAIL=%s, want walk or write", mode));
      return;
    end
    walk = mode == "walk";
    env.start();
    directed_mode();
    for (int round = 0; round < 6; round++) begin
      int unsigned writer = 1 + pick(NUM_TENANTS - 1);
      longint unsigned page = fresh_page();
      longint unsigned table_line = env.ctx.tiers.remap_line(page);
      line_t line = page_line(page, pick(LINES_PER_PAGE));
      tb_sparse_mem mem;
      longint unsigned mem_line;
      line_data_t old_memory;
      tb_axi_txn txn;
      tb_host_req req;
      tb_fault_t faults[$];
      int unsigned waited = 0;
      int unsigned lost = 0;
      int unsigned walks = 0;
      string text = $sformatf("round %0d (%s fails, page in %s)", round, mode,
                              round % 2 == 1 ? "HBM" : "DDR5");

      make_page(page, 0, round % 2 == 1);
      preload_page(page);

      // A partial device write fills the line, so the bank holds it modified with its bias
      txn = env.dev[round%NUM_DEV_PORTS].write_line(line, random_line(),
                                                    random_mask() & ~line_mask_t'(1), 3,
                                                    AXI_USER_W'(writer));
      env.wait_txn(txn);
      expect_okay('{txn}, text);

      // Two flips take the page's translation out of every cache, so the write-back must walk
      if (walk) begin
        flip_ok(page, 1, writer);
        flip_ok(page, 0, writer);
      end
      env.home_of(line, mem, mem_line);
      old_memory = mem.peek(mem_line);
      if (walk) begin
        env.ctx.hbm.read_error[table_line] = 1;
        env.ctx.fail_pages[page] = 1;
      end else begin
        mem.write_error[mem_line] = 1;
      end

      req = env.host.request(HREQ_RDOWN, line, TENANT_W'(pick(NUM_TENANTS)), '0, '0, 0);
      env.wait_req(req);
      if (req.complete && !req.got_err) begin
        granted++;
        tb_log::count("wb_err_after_grant_granted");
      end

      // The failed write-back, then time for the block to act on it
      while (lost == 0 && waited < 2000) begin
        tb_fault_t some[$];
        env.cycles(20);
        waited += 20;
        env.read_faults(some, FAULT_DEPTH + 1, 0);
        foreach (some[i]) begin
          faults.push_back(some[i]);
          if (some[i].kind == FLT_WB_ERR && some[i].line == line) lost++;
        end
      end
      env.ctx.hbm.read_error.delete(table_line);
      env.ctx.fail_pages.delete(page);
      mem.write_error.delete(mem_line);
      env.cycles(500);
      begin
        tb_fault_t rest[$];
        env.read_faults(rest);
        foreach (rest[i]) faults.push_back(rest[i]);
      end

      lost = 0;
      foreach (faults[i]) begin
        if (faults[i].kind == FLT_WB_ERR && faults[i].line == line) begin
          lost++;
          tb_log::check(faults[i].source == FSRC_BANK0 + bank_of(line)
                        && faults[i].tenant == writer, $sformatf(
                        "%s: WB_ERR source %0d tenant %0d, want source %0d tenant %0d", text,
                        faults[i].source, faults[i].tenant, FSRC_BANK0 + bank_of(line), writer));
        end else if (walk && faults[i].kind == FLT_WALK_ERR && faults[i].source == FSRC_REMAP
                     && page_of(faults[i].line) == page) begin
          walks++;
        end else if (walk && req.got_err && faults[i].kind == FLT_FILL_ERR
                     && faults[i].line == line) begin
          tb_log::count("wb_err_after_grant_fill_failed");
        end else begin
          tb_log::error($sformatf("%s: unexpected fault %s source %0d tenant %0d line %h", text,
                                  faults[i].kind.name(), faults[i].source, faults[i].tenant,
                                  faults[i].line));
        end
      end
      tb_log::check(lost == 1, $sformatf("%s: %0d WB_ERR faults for line %h, want one", text, lost,
                                         line));
      if (walk) tb_log::check(walks >= 1, $sformatf("%s: no WALK_ERR for page %h", text, page));
      tb_log::check(mem.peek(mem_line) == old_memory, $sformatf(
                    "%s: memory of line %h changed although its write-back failed", text, line));

      // The lost write is gone from the model, and every read from either side returns memory
      if (lost == 1) begin
        env.ctx.model.write_back_lost(line, mem.peek(mem_line));
        if (env.host.state_of(line) != HOST_I) begin
          tb_log::count("wb_err_after_grant_host_kept");
          env.host.load(line, env.now);
        end else begin
          tb_log::count("wb_err_after_grant_host_invalidated");
        end
        host_release(line);
        check_line(line, (round + 1) % NUM_DEV_PORTS);
        host_take(line, HREQ_RDOWN);
        if (env.host.state_of(line) != HOST_I) env.host.load(line, env.now);
        host_release(line);
        check_line(line, (round + 2) % NUM_DEV_PORTS);
        check_written_back(line);
      end
    end
    $display("wb_err_after_grant: %0d of 6 RdOwns granted before their write-back failed",
             granted);
    require_cover("wb_err_after_grant_granted", 3);
    expect_no_faults();
  endtask
endclass
