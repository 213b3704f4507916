// Host-side directed tests: unexpected messages, bias, crossings, pipeline-model cases

class tb_host_tests extends tb_base_tests;

  function new(virtual tb_bank_bus_if bus, int unsigned bank_id);
    super.new(bus, bank_id);
  endfunction

  virtual task automatic run_test();
    case (test_name)
      "host_unexpected": test_host_unexpected();
      "dev_bias": test_dev_bias();
      "crossings": test_crossings();
      "m1_sf_alloc": test_m1_sf_alloc();
      "m2_clean_snoop_wb": test_m2_clean_snoop_wb();
      default: super.run_test();
    endcase
  endtask

  function int unsigned snoops_of(line_t line);
    return (host.inv_seen.exists(line) ? host.inv_seen[line] : 0) +
        (host.data_seen.exists(line) ? host.data_seen[line] : 0);
  endfunction

  function bit fault_seen_for(line_t line);
    foreach (unexpected_lines[i]) if (unexpected_lines[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  // DirtyEvict while the snoop filter lists the host only as shared
  task automatic test_host_unexpected();
    line_t line;
    bank_op op;
    bank_op evict;
    data_t bad;
    int unsigned snoops_before;
    int unsigned writes_before;
    wait_init();

    for (int round = 0; round < 4; round++) begin
      line = bank_line(650 + round, 3);
      // Rounds 1 and 3 start from a dirty bank line, which RdShared leaves dirty in S
      if (round % 2 == 1) begin
        dev_write(op, 0, line, FULL_BE, random_data());
        wait_op(op);
      end
      void'(host.request(OP_H_RDSHARED, line, 4));
      wait_host(line);
      if (round >= 2) host.drop(line);

      // The host breaks the protocol: the data must be dropped
      bad = random_data();
      evict = host.request(OP_H_DIRTYEVICT, line, 4);
      evict.data = bad;
      expected_host_unexpected++;
      writes_before = lane.writes_of(line);
      wait_host(line);
      tick(20);
      if (!fault_seen_for(line)) begin
        tb_log::error($sformatf("DirtyEvict of shared line %08h raised no HOST_UNEXPECTED", line));
      end
      if (lane.writes_of(line) != writes_before) begin
        tb_log::error($sformatf("DirtyEvict of shared line %08h was written to memory", line));
      end

      // The entry is gone, so a device write needs no snoop
      snoops_before = snoops_of(line);
      dev_write(op, 1, line, random_be(), random_data());
      wait_op(op);
      if (snoops_of(line) != snoops_before) begin
        tb_log::error($sformatf(
                      "device write to line %08h snooped the host after its unexpected DirtyEvict removed the entry",
                      line
                      ));
      end
      dev_read(op, 2, line);
      wait_op(op);
    end

    // A DirtyEvict with no entry at all is a crossing that lost the race, not a fault
    line = bank_line(655, 3);
    host.copy_data[line] = random_data();
    host.state[line] = HOST_M;
    host.ever_granted[line] = 1'b1;
    evict = host.request(OP_H_DIRTYEVICT, line, 4);
    wait_host(line);
    tick(20);
    if (fault_seen_for(line)) begin
      tb_log::error($sformatf("DirtyEvict of unlisted line %08h raised HOST_UNEXPECTED", line));
    end
    if (lane.writes_of(line) != 0) begin
      tb_log::error($sformatf("DirtyEvict of unlisted line %08h was written to memory", line));
    end
    dev_read(op, 0, line);
    wait_op(op);
  endtask

  // Device-biased pages: device traffic only, sharing sets with host-biased host lines
  task automatic test_dev_bias();
    int unsigned base;
    int unsigned set;
    line_t line;
    base = $urandom_range(BANK_SETS - 1);
    for (int i = 0; i < arg("SETS", 4); i++) begin
      set = (base + i * 53) % BANK_SETS;
      for (int j = 0; j < 12; j++) begin
        line = bank_line(set, 100 + j);
        dev_lines.push_back(line);
        lane.device_pages[page_of(line)] = 1'b1;
      end
      for (int j = 0; j < 10; j++) begin
        line = bank_line(set, 300 + j);
        if (lane.device_biased(line)) tb_log::error("testbench: host line on a device-biased page");
        host.lines.push_back(line);
      end
    end
    cfg.flush_lo = '0;
    cfg.flush_hi = '1;
    probe_pct = 1;
    lane.lat_min = 4;
    lane.lat_max = 120;
    lane.ready_pct = 85;
    host_active = 1'b1;
    host.req_pct = 30;
    host.mod_pct = 10;
    host.drop_pct = 2;
    tb_log::info($sformatf(
                 "%0d device lines on %0d device-biased pages, %0d host lines",
                 dev_lines.size(),
                 lane.device_pages.size(),
                 host.lines.size()
                 ));
    wait_init();
    run_traffic(arg("OPS", 5000));
    if (tb_log::seen("snoop BISnpInv") + tb_log::seen("snoop BISnpData") == 0) begin
      tb_log::error("no snoop at all: the host lines did not load the snoop filter");
    end
  endtask

  // Crossings from the specification, each driven so that the two messages really cross
  task automatic test_crossings();
    wait_init();
    cross_eviction();
    cross_rdown_from_s();
    cross_device_miss();
  endtask

  // Snoop against DirtyEvict and CleanEvict. Timing 0 sends the eviction while the bank
  // offers the snoop; timing 1 sends it as the snoop arrives and answers after it is in.
  task automatic cross_eviction();
    line_t line;
    bank_op op;
    bank_op device;
    bank_op evict;
    bit dirty;
    bit device_write;
    int unsigned writes_before;
    int unsigned reads_before;
    for (int k = 0; k < 16; k++) begin
      line = bank_line(660 + k, 2);
      dirty = k % 2 == 0;
      device_write = (k / 2) % 2 == 0;
      void'(host.request(OP_H_RDOWN, line, 4));
      wait_host(line);
      if (dirty) host.modify(line);
      writes_before = lane.writes_of(line);
      reads_before  = lane.reads_of(line);

      if ((k / 4) % 2 == 0) begin
        snoop_ready_pct = 0;
        if (device_write) dev_write(device, 0, line, random_be(), random_data());
        else dev_read(device, 0, line);
        wait_snoop_offered("eviction crossing");
        evict = host.request(dirty ? OP_H_DIRTYEVICT : OP_H_CLEANEVICT, line, 4);
        wait_accepted(evict);
        tick($urandom_range(12));
        snoop_ready_pct = 100;
      end else begin
        host.evict_on_snoop = 1'b1;
        if (device_write) dev_write(device, 0, line, random_be(), random_data());
        else dev_read(device, 0, line);
        while (!host.busy(line) && !device.answered) tick();
        host.evict_on_snoop = 1'b0;
        evict = host.inflight.exists(line) ? host.inflight[line] : null;
      end

      wait_op(device);
      wait_host(line);
      if (evict == null) begin
        tb_log::error($sformatf("line %08h: the eviction never crossed the snoop", line));
        continue;
      end
      if (!host.answered_at.exists(line) || evict.answer_cycle <= host.answered_at[line]) begin
        tb_log::error(
            $sformatf(
            "%s of line %08h got Cmp before the crossing snoop was answered", evict.op.name(), line
            ));
      end
      if (lane.writes_of(line) != writes_before) tb_log::count("crossing snoop data written back");
      if (dirty && !device_write && lane.reads_of(line) != reads_before) begin
        tb_log::error($sformatf(
                      "line %08h was read from memory although the snoop brought dirty data", line
                      ));
      end
      tb_log::count(dirty ? "crossing DirtyEvict" : "crossing CleanEvict");
      dev_read(op, 1, line);
      wait_op(op);
      wait_idle("eviction crossing");
    end
  endtask

  // Snoop against a RdOwn sent from S
  task automatic cross_rdown_from_s();
    line_t  line;
    bank_op device;
    bank_op upgrade;
    for (int k = 0; k < 6; k++) begin
      line = bank_line(680 + k, 2);
      if (k % 2 == 1) begin
        dev_write(device, 0, line, FULL_BE, random_data());
        wait_op(device);
      end
      void'(host.request(OP_H_RDSHARED, line, 4));
      wait_host(line);

      snoop_ready_pct = 0;
      dev_write(device, 1, line, random_be(), random_data());
      wait_snoop_offered("RdOwn crossing");
      upgrade = host.request(OP_H_RDOWN, line, 4);
      wait_accepted(upgrade);
      tick(k * 3);
      snoop_ready_pct = 100;
      wait_op(device);
      wait_host(line);
      if (upgrade.got_err) begin
        tb_log::error($sformatf("RdOwn from S of line %08h failed", line));
      end else if (host.state_of(line) != HOST_E) begin
        tb_log::error(
            $sformatf(
            "RdOwn from S of line %08h left the host in %s", line, host.state_of(line).name()));
      end
      if (!host.answered_at.exists(line) || upgrade.answer_cycle <= host.answered_at[line]) begin
        tb_log::error($sformatf("GO_E for line %08h came before the snoop was answered", line));
      end
      tb_log::count("crossing RdOwn from S");
      host.modify(line);
      void'(host.request(OP_H_DIRTYEVICT, line, 4));
      wait_host(line);
      wait_idle("RdOwn crossing");
    end
  endtask

  // A host request that meets a device miss in flight waits for the fill
  task automatic cross_device_miss();
    line_t line;
    bank_op device;
    bank_op request;
    akm_op_e kind;
    longint unsigned start;
    for (int k = 0; k < 8; k++) begin
      line = bank_line(690 + k, 2);
      case (k / 2)
        0: kind = OP_H_RDSHARED;
        1: kind = OP_H_RDOWN;
        2: kind = OP_H_WRLINE;
        default: kind = OP_H_RDOWN;
      endcase
      lane.hold_reads = 1'b1;
      if (k % 2 == 0) dev_read(device, 0, line);
      else dev_write(device, 0, line, random_be(), random_data());
      start = cycle;
      while (!lane.busy(line, 1'b0) && cycle - start < 1000) tick();
      if (!lane.busy(line, 1'b0))
        tb_log::error($sformatf("no fill for the miss of line %08h", line));

      if (kind == OP_H_WRLINE) request = host.request(kind, line, 5, random_be(), random_data());
      else request = host.request(kind, line, 5);
      wait_accepted(request);
      tick(50);
      if (request.answered) begin
        tb_log::error(
            $sformatf(
            "%s of line %08h answered while a device miss to it was filling", kind.name(), line));
      end
      lane.hold_reads = 1'b0;
      wait_op(device);
      wait_host(line);
      if (k % 2 == 1 && kind == OP_H_RDOWN) wait_write_back(line, 1);
      wait_idle("device miss crossing");
      if (lane.reads_of(line) != 1) begin
        tb_log::error($sformatf(
                      "%s after a device miss of line %08h: %0d memory reads, expected the one fill",
                      kind.name(),
                      line,
                      lane.reads_of(
                          line
                      )
                      ));
      end
      if (k % 2 == 1 && kind == OP_H_RDOWN && lane.writes_of(line) != 1) begin
        tb_log::error($sformatf(
                      "RdOwn over the dirty line %08h: %0d write-backs, expected one",
                      line,
                      lane.writes_of(
                          line
                      )
                      ));
      end
      tb_log::count("crossing host request and device miss");
    end
  endtask

  // Pipeline-model counterexample M1: two host misses race for the last snoop-filter way
  task automatic test_m1_sf_alloc();
    line_t lines[$];
    bank_op requests[$];
    int unsigned held;
    int unsigned fresh;
    int unsigned set;
    int unsigned snoops;
    int unsigned needed;
    wait_init();
    for (int round = 0; round < 6; round++) begin
      set   = 700 + round * 3;
      held  = round < 3 ? 15 : 14;
      fresh = (SF_WAYS + 1 - held) + round % 3;
      lines.delete();
      requests.delete();
      for (int i = 0; i < held + fresh; i++) lines.push_back(bank_line(set, 10 + i));
      for (int i = 0; i < held; i++) begin
        void'(host.request(OP_H_RDOWN, lines[i], 6));
        wait_host(lines[i]);
        if (i % 3 == 0) host.modify(lines[i]);
      end

      lane.hold_reads = 1'b1;
      for (int i = 0; i < fresh; i++) begin
        requests.push_back(host.request(i % 2 == 0 ? OP_H_RDOWN : OP_H_RDSHARED, lines[held+i], 6));
      end
      settle(200, 3000);
      tb_log::info($sformatf(
                   "set %0d: %0d held, %0d new host misses, %0d fills in flight",
                   set,
                   held,
                   fresh,
                   lane.outstanding.size()
                   ));
      lane.hold_reads = 1'b0;
      foreach (requests[i]) wait_host(requests[i].line);
      wait_idle("snoop-filter race");

      snoops = 0;
      foreach (lines[i]) snoops += host.inv_seen.exists(lines[i]) ? host.inv_seen[lines[i]] : 0;
      needed = held + fresh - SF_WAYS;
      if (snoops < needed) begin
        tb_log::error($sformatf(
                      "set %0d: %0d lines granted to the host with %0d back-invalidates, the set holds %0d",
                      set,
                      held + fresh,
                      snoops,
                      SF_WAYS
                      ));
      end
      tb_log::count("snoop-filter races", 1);
    end
  endtask

  // Pipeline-model counterexample M2: a clean snoop answer must not fill from memory while
  // the write-back buffer holds newer data. A device write may wait for the B of an issued
  // write-back, but replaces the data of one that has not been issued.
  task automatic test_m2_clean_snoop_wb();
    line_t line;
    bank_op op;
    bank_op device;
    bit held;
    bit dropped;
    bit device_write;
    int unsigned reads_before;
    int unsigned writes_before;
    int unsigned snoops_before;
    longint unsigned start;
    wait_init();
    for (int round = 0; round < 8; round++) begin
      line = bank_line(720 + round, 1);
      held = round % 2 == 0;
      dropped = (round / 2) % 2 == 1;
      device_write = round >= 4;
      // A fill gives the bank copy a known bias, so the host request can use it
      dev_read(op, 0, line);
      wait_op(op);
      dev_write(op, 1, line, random_be(), random_data());
      wait_op(op);

      // Held B or write-back not yet issued
      writes_before = lane.writes_of(line);
      if (held) lane.hold_writes = 1'b1;
      else lane.block_writes = 1'b1;
      void'(host.request(OP_H_RDOWN, line, 4));
      wait_host(line);
      if (held) begin
        start = cycle;
        while (!lane.busy(line, 1'b1) && cycle - start < 1000) tick();
        if (!lane.busy(line, 1'b1)) begin
          tb_log::error($sformatf("RdOwn over dirty line %08h issued no write-back", line));
        end
      end else if (lane.writes_of(line) != writes_before) begin
        tb_log::error("testbench: a write-back was issued while the lane refused writes");
      end
      if (dropped) host.drop(line);

      reads_before  = lane.reads_of(line);
      snoops_before = snoops_of(line);
      if (device_write) dev_write(device, 2, line, random_be(), random_data());
      else dev_read(device, 2, line);
      if (device_write && held) begin
        tick(300);
        if (!device.answered) tb_log::count("device write waited for the write-back's B");
        lane.hold_writes = 1'b0;
      end
      wait_op(device, 2000);
      if (snoops_of(line) == snoops_before) begin
        tb_log::error($sformatf(
                      "device access to line %08h, listed at the host, sent no snoop", line));
      end
      // Once the B is back, memory holds the data and may be read
      if (!(device_write && held) && lane.reads_of(line) != reads_before) begin
        tb_log::error(
            $sformatf(
            "line %08h was read from memory while the write-back buffer held newer data", line));
      end
      lane.hold_writes  = 1'b0;
      lane.block_writes = 1'b0;
      wait_idle("clean snoop");
      dev_read(op, 3, line);
      wait_op(op);
      wait_idle("clean snoop read");
      tb_log::count("clean snoop over a buffered write-back");
    end
  endtask
endclass
