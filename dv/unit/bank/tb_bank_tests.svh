// Random traffic and the first directed tests

class tb_base_tests extends tb_env;

  function new(virtual tb_bank_bus_if bus, int unsigned bank_id);
    super.new(bus, bank_id);
  endfunction

  function int unsigned arg(string name, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  virtual task automatic run_test();
    case (test_name)
      "rand_dev": test_random(1'b0);
      "rand_mixed": test_random(1'b1);
      "same_line": test_same_line();
      "replay_order_goack": test_replay_order_goack();
      "mshr_exhaust": test_mshr_exhaust();
      "wbb_hit": test_wbb_hit();
      "wbb_full": test_wbb_full();
      "fill_error": test_fill_error();
      "wb_error": test_wb_error();
      "sf_evict": test_sf_evict();
      "host_rdown_dirty": test_host_rdown_dirty();
      "host_wrline_partial": test_host_wrline_partial();
      "probe_flush": test_probe_flush();
      "way_mask": test_way_mask();
      default: tb_log::error($sformatf("unknown test %s", test_name));
    endcase
  endtask

  task automatic run_traffic(int unsigned ops);
    dev_ops_target = ops;
    dev_active = 1'b1;
    while (dev_ops_issued < ops) tick(100);
    dev_active  = 1'b0;
    host_active = 1'b0;
  endtask

  // Random traffic over a pool of sets; +SETS, +PER_SET, +OPS, +MASKS, +LIMITS, +STRESS, +LAT
  task automatic test_random(bit with_host);
    setup_random(with_host);
    wait_init();
    run_traffic(arg("OPS", 5000));
  endtask

  function void setup_random(bit with_host);
    int unsigned sets;
    int unsigned per_set;
    int unsigned base;
    int unsigned set;
    int unsigned tag_base;
    line_t low;
    line_t high;
    sets = arg("SETS", 8);
    per_set = arg("PER_SET", 20);
    base = $urandom_range(BANK_SETS - 1);
    for (int i = 0; i < sets; i++) begin
      set = (base + i * 37) % BANK_SETS;
      tag_base = $urandom_range(4000);
      for (int j = 0; j < per_set; j++) dev_lines.push_back(bank_line(set, tag_base + j * 3));
    end
    for (int i = 0; i < 6; i++) begin
      ro_lines.push_back(bank_line((base + (sets + i) * 37) % BANK_SETS, 7));
      lane.flaky[ro_lines[i]] = 1'b1;
    end
    lane.flaky_pct = 15;
    lane.lat_min   = 4;
    lane.lat_max   = arg("LAT", 150);
    lane.ready_pct = 85;

    if (arg("MASKS", 1) != 0) begin
      for (int t = 0; t < 6; t++) cfg.way_mask[t] = chance(30) ? 16'hFFFF : 16'($urandom);
    end
    if (arg("LIMITS", 1) != 0) begin
      for (int t = 0; t < 6; t++) begin
        cfg.mshr_max[t] = MSHR_COUNT_W'($urandom_range(128, 4));
        cfg.mshr_min[t] = MSHR_COUNT_W'($urandom_range(7));
      end
    end
    low  = dev_lines[0];
    high = dev_lines[0];
    foreach (dev_lines[i]) begin
      if (dev_lines[i] < low) low = dev_lines[i];
      if (dev_lines[i] > high) high = dev_lines[i];
    end
    cfg.flush_lo = low;
    cfg.flush_hi = high;
    probe_pct = arg("PROBES", 1);
    query_pct = arg("QUERIES", 50);

    if (with_host) begin
      foreach (dev_lines[i]) if (i % 2 == 0) host.lines.push_back(dev_lines[i]);
      for (int i = 0; i < 8; i++) begin
        host.lines.push_back(bank_line((base + i * 37) % BANK_SETS, 4001 + i));
      end
      host_active = 1'b1;
      host.req_pct = 25;
      host.mod_pct = 10;
      host.drop_pct = 2;
      host.wrline_from_m = 1'b1;
    end
    if (arg("STRESS", 0) != 0) begin
      grant_ready_pct = 60;
      snoop_ready_pct = 60;
      host.goack_delay_max = 40;
      host.snoop_delay_max = 30;
      lane.ready_pct = 50;
    end
    tb_log::info(
        $sformatf(
        "%0d device lines in %0d sets, %0d host lines", dev_lines.size(), sets, host.lines.size()));
  endfunction

  // A handful of lines in two sets, every source at once
  task automatic test_same_line();
    for (int i = 0; i < 3; i++) begin
      dev_lines.push_back(bank_line(40, 11 + i));
      dev_lines.push_back(bank_line(41, 21 + i));
    end
    for (int i = 0; i < 4; i++) host.lines.push_back(dev_lines[i]);
    cfg.way_mask[0] = 16'h0003;
    cfg.way_mask[1] = 16'h0001;
    lane.lat_min = 2;
    lane.lat_max = 30;
    lane.ready_pct = 90;
    probe_pct = 3;
    host_active = 1'b1;
    host.req_pct = 30;
    host.mod_pct = 15;
    host.drop_pct = 3;
    host.goack_delay_max = 20;
    host.snoop_delay_max = 10;
    host.wrline_from_m = 1'b1;
    wait_init();
    run_traffic(arg("OPS", 4000));
  endtask

  // Design-review finding 2: same-ID writes around the GoAck that frees the line
  task automatic test_replay_order_goack();
    line_t line;
    bank_op op;
    bank_op grant;
    bank_op first;
    bank_op second;
    bank_op check;
    be_t first_be;
    be_t second_be;
    data_t second_data;
    int offset;
    wait_init();
    for (int k = 0; k < 16; k++) begin
      line = bank_line(100 + k, 5);
      dev_write(op, 0, line, FULL_BE, random_data());
      wait_op(op);

      host.goack_hold[line] = 1'b1;
      grant = host.request(k % 2 == 1 ? OP_H_RDOWN : OP_H_RDSHARED, line, 4);
      wait_op(grant);
      if (k % 2 == 1 && host.state_of(line) == HOST_E) host.modify(line);

      first_be  = '0;
      second_be = '0;
      for (int i = 0; i < 32; i++) first_be[i] = 1'b1;
      for (int i = 16; i < 48; i++) second_be[i] = 1'b1;
      dev_write(first, 1, line, first_be, random_data());
      tick(40);
      if (first.answered) begin
        tb_log::error($sformatf(
                      "write to line %08h completed while the line was held for GoAck", line));
      end

      offset = k - 8;
      second_data = random_data();
      if (offset < 0) begin
        dev_write(second, 1, line, second_be, second_data);
        tick(-offset);
        host.goack_hold[line] = 1'b0;
      end else begin
        host.goack_hold[line] = 1'b0;
        tick(offset);
        dev_write(second, 1, line, second_be, second_data);
      end
      wait_op(first);
      wait_op(second);
      dev_read(check, 2, line);
      wait_op(check);
      if (check.answered && !check.got_err && check.got_data[255:128] != second_data[255:128]) begin
        tb_log::error(
            $sformatf(
            "line %08h (GoAck offset %0d): the older write landed over the newer one", line, offset
            ));
      end
      wait_idle("replay step");
    end
  endtask

  // MSHR_MAX and MSHR_MIN with fills held at the lane
  task automatic test_mshr_exhaust();
    bank_op op;
    int unsigned pool;
    wait_init();

    // One tenant against its limit
    cfg.mshr_max[1] = 6;
    lane.hold_reads = 1'b1;
    for (int i = 0; i < 30; i++) dev_read(op, i % NUM_DEV_PORTS, bank_line(200 + i, 3), 1);
    settle();
    tb_log::info($sformatf("tenant 1: %0d fills in flight with MSHR_MAX 6", lane.fills_out[1]));
    if (lane.fills_out[1] != 6) begin
      tb_log::error($sformatf(
                    "tenant 1 has %0d fills in flight with 30 misses waiting and MSHR_MAX 6",
                    lane.fills_out[1]
                    ));
    end
    lane.hold_reads = 1'b0;
    wait_idle("limit phase");

    // Two tenants fill the shared pool, a third still gets its minimum
    cfg.mshr_max[1] = MSHR_COUNT_W'(MSHRS);
    cfg.mshr_min[2] = 8;
    pool = MSHRS - 8;
    lane.hold_reads = 1'b1;
    for (int i = 0; i < 62; i++) dev_read(op, i % 2, bank_line(300 + i, 3), 3);
    for (int i = 0; i < 62; i++) begin
      dev_write(op, i % 2, bank_line(400 + i, 3), random_be(), random_data(), 4);
    end
    settle();
    tb_log::info($sformatf(
                 "%0d requests still wait to enter the bank", issue_q.size() + (presented != null)
                 ));
    tb_log::info($sformatf(
                 "tenants 3 and 4: %0d and %0d fills in flight, shared pool %0d",
                 lane.fills_out[3],
                 lane.fills_out[4],
                 pool
                 ));
    if (lane.fills_out[3] + lane.fills_out[4] != pool) begin
      tb_log::error($sformatf(
                    "tenants 3 and 4 hold %0d fills with 124 misses waiting, the shared pool is %0d",
                    lane.fills_out[3] + lane.fills_out[4],
                    pool
                    ));
    end
    for (int i = 0; i < 8; i++) dev_read(op, 2 + i % 2, bank_line(500 + i, 3), 2);
    settle();
    tb_log::info($sformatf("tenant 2: %0d fills in flight with MSHR_MIN 8", lane.fills_out[2]));
    if (lane.fills_out[2] != 8) begin
      tb_log::error(
          $sformatf(
          "tenant 2 got %0d of its 8 reserved MSHRs while others fill the pool", lane.fills_out[2]
          ));
    end
    lane.hold_reads = 1'b0;
    wait_idle("minimum phase");
  endtask

  // A read miss to a dirty victim still in the write-back buffer
  task automatic test_wbb_hit();
    line_t first;
    line_t second;
    line_t third;
    bank_op op;
    bank_op read;
    int unsigned reads_before;
    longint unsigned start;
    wait_init();
    cfg.way_mask[5] = 16'h0001;
    cfg.way_mask[6] = 16'h0002;
    cfg.way_mask[7] = 16'h0004;
    first = bank_line(300, 1);
    second = bank_line(300, 2);
    third = bank_line(300, 3);

    // Write-back issued, its B held
    dev_write(op, 0, first, FULL_BE, random_data(), 5);
    wait_op(op);
    lane.hold_writes = 1'b1;
    dev_write(op, 0, second, FULL_BE, random_data(), 5);
    wait_op(op);
    start = cycle;
    while (!lane.busy(first, 1'b1) && cycle - start < 1000) tick();
    if (!lane.busy(first, 1'b1)) tb_log::error("evicted dirty line was not written back");
    reads_before = lane.reads_of(first);
    dev_read(read, 1, first, 6);
    wait_op(read, 2000);
    if (lane.reads_of(first) != reads_before) begin
      tb_log::error("read miss to a line in the write-back buffer was sent to memory");
    end else if (read.answered && lane.busy(first, 1'b1)) begin
      tb_log::count("read filled from the write-back buffer");
    end
    lane.hold_writes = 1'b0;
    wait_idle("issued write-back");

    // Write-back not yet issued: the lane refuses writes
    lane.block_writes = 1'b1;
    dev_write(op, 0, third, FULL_BE, random_data(), 5);
    wait_op(op);
    tick(50);
    dev_write(op, 3, second, random_be(), random_data(), 7);
    wait_op(op, 2000);
    dev_read(read, 1, second, 6);
    wait_op(read, 2000);
    if (lane.reads_of(second) != 0) begin
      tb_log::error("line with an unissued write-back was read from memory");
    end else if (read.answered && lane.writes_of(second) == 0) begin
      tb_log::count("read of an unissued write-back");
    end
    lane.block_writes = 1'b0;
    wait_idle("unissued write-back");
  endtask

  // Write-back acks stalled until the buffer is full
  task automatic test_wbb_full();
    line_t  hit_line;
    bank_op op;
    bank_op read;
    wait_init();
    cfg.way_mask[5] = 16'h0001;
    hit_line = bank_line(900, 1);
    dev_read(op, 0, hit_line);
    wait_op(op);
    for (int i = 0; i < 36; i++) begin
      dev_write(op, i % NUM_DEV_PORTS, bank_line(600 + i, 1), FULL_BE, random_data(), 5);
    end
    wait_idle("fill phase");

    lane.hold_writes = 1'b1;
    for (int i = 0; i < 36; i++) begin
      dev_write(op, i % NUM_DEV_PORTS, bank_line(600 + i, 2), FULL_BE, random_data(), 5);
    end
    settle();
    tb_log::info($sformatf("%0d write-backs in flight with their B held", lane.writes_out));
    if (lane.writes_out == 0) tb_log::error("no dirty victim was written back");
    dev_read(read, 1, hit_line);
    wait_op(read, 500);
    if (!read.answered) tb_log::error("a hit waited behind the full write-back buffer");
    lane.hold_writes = 1'b0;
    wait_idle("drain");
  endtask

  // Fills that come back with an error
  task automatic test_fill_error();
    line_t  lines [6];
    bank_op op;
    bank_op other;
    wait_init();
    for (int i = 0; i < 6; i++) begin
      lines[i] = bank_line(700 + i, 9);
      lane.fail_fill[lines[i]] = 1'b1;
      if (i < 5) model.fill_fails[lines[i]] = 1'b1;
    end

    dev_read(op, 0, lines[0], 2);
    wait_op(op);
    dev_read(op, 1, lines[1], 2);
    dev_read(other, 2, lines[1], 3);
    wait_op(op);
    wait_op(other);
    dev_write(op, 0, lines[2], random_be(), random_data(), 2);
    wait_op(op);
    void'(host.request(OP_H_RDSHARED, lines[3], 4));
    wait_host(lines[3]);
    void'(host.request(OP_H_RDOWN, lines[4], 4));
    wait_host(lines[4]);
    dev_read(op, 3, lines[0], 2);
    wait_op(op);
    if (lane.reads_of(lines[0]) < 2) tb_log::error("line was installed after its fill failed");

    // A full-line write needs no fill
    dev_write(op, 1, lines[5], FULL_BE, random_data(), 2);
    wait_op(op);
    dev_read(op, 1, lines[5], 2);
    wait_op(op);
    if (lane.reads_of(lines[5]) != 0) tb_log::error("full-line write read the line from memory");
    wait_idle("errors");

    // Nothing was applied, and the lines read normally once memory recovers
    for (int i = 0; i < 5; i++) begin
      lane.fail_fill[lines[i]]   = 1'b0;
      model.fill_fails[lines[i]] = 1'b0;
    end
  endtask

  // Write-backs that come back with an error lose their data
  task automatic test_wb_error();
    line_t  line;
    line_t  first;
    line_t  second;
    bank_op op;
    wait_init();
    line = bank_line(800, 4);
    dev_write(op, 0, line, FULL_BE, random_data(), 1);
    wait_op(op);
    lane.fail_writes[line] = 1;
    void'(try_probe(OP_PRB_FLUSH_LINE, line));
    wait_probes();
    wait_idle("flush");
    if (lane.writes_of(line) != 1)
      tb_log::error("flush of a dirty line did not write it back once");
    model.set_value(line, lane.read_mem(line));
    dev_read(op, 1, line, 1);
    wait_op(op);

    cfg.way_mask[5] = 16'h0001;
    first = bank_line(810, 1);
    second = bank_line(810, 2);
    dev_write(op, 0, first, FULL_BE, random_data(), 5);
    wait_op(op);
    lane.fail_writes[first] = 1;
    dev_write(op, 0, second, FULL_BE, random_data(), 5);
    wait_op(op);
    wait_write_back(first, 1);
    wait_idle("eviction");
    if (lane.writes_of(first) != 1) tb_log::error("evicted dirty line was not written back once");
    model.set_value(first, lane.read_mem(first));
    dev_read(op, 2, first, 0);
    wait_op(op);
    tick(20);
    if (tb_log::seen("fault FLT_WB_ERR") != 2) begin
      tb_log::error($sformatf(
                    "%0d WB_ERR faults for 2 failed write-backs", tb_log::seen("fault FLT_WB_ERR")
                    ));
    end
  endtask

  // Design-review finding 3: a snoop-filter eviction crossing the victim's DirtyEvict
  task automatic test_sf_evict();
    line_t lines[17];
    bank_op op;
    bank_op request;
    int victim;
    longint unsigned start;
    wait_init();
    for (int i = 0; i < 17; i++) lines[i] = bank_line(500, 10 + i);
    for (int i = 0; i < 16; i++) begin
      void'(host.request(OP_H_RDOWN, lines[i], 6));
      wait_host(lines[i]);
      if (host.state_of(lines[i]) == HOST_E) host.modify(lines[i]);
    end
    host.evict_on_inv = 1'b1;
    request = host.request(OP_H_RDSHARED, lines[16], 6);
    victim = -1;
    start = cycle;
    while (victim < 0 && !request.answered && cycle - start < 5000) begin
      tick();
      for (int i = 0; i < 16; i++) begin
        if (host.inv_seen.exists(lines[i])) victim = i;
      end
    end
    if (victim < 0) begin
      tb_log::error("a host read into a full snoop-filter set sent no BISnpInv");
    end else begin
      tb_log::info($sformatf("snoop-filter victim is line %08h", lines[victim]));
      dev_write(op, 0, lines[victim], random_be(), random_data());
    end
    wait_host(lines[16]);
    wait_idle("eviction crossing");
    host.evict_on_inv = 1'b0;
    if (tb_log::seen("DirtyEvict crossing a snoop") == 0)
      tb_log::error("the DirtyEvict never crossed the snoop");

    // The victim is never a line whose grant waits for GoAck
    for (int i = 0; i < 17; i++) lines[i] = bank_line(520, 10 + i);
    for (int i = 0; i < 15; i++) begin
      void'(host.request(OP_H_RDOWN, lines[i], 6));
      wait_host(lines[i]);
    end
    host.goack_hold[lines[15]] = 1'b1;
    op = host.request(OP_H_RDOWN, lines[15], 6);
    wait_op(op);
    request = host.request(OP_H_RDSHARED, lines[16], 6);
    wait_op(request, 5000);
    host.goack_hold[lines[15]] = 1'b0;
    wait_idle("held grant");
  endtask

  // Design-review finding 1: RdOwn over a dirty bank line
  task automatic test_host_rdown_dirty();
    line_t line;
    bank_op op;
    int unsigned writes_before;
    wait_init();

    for (int round = 0; round < 4; round++) begin
      line = bank_line(530 + round, 1);
      // A fill gives the bank copy a known bias, so the host request can use it
      dev_read(op, 0, line);
      wait_op(op);
      dev_write(op, 1, line, random_be(), random_data());
      wait_op(op);
      if (round >= 2) begin
        // From S: the bank keeps its dirty copy after a RdShared
        void'(host.request(OP_H_RDSHARED, line, 4));
        wait_host(line);
      end
      writes_before = lane.writes_of(line);
      if (round % 2 == 1) lane.hold_writes = 1'b1;
      void'(host.request(OP_H_RDOWN, line, 4));
      wait_host(line);
      if (round % 2 == 1) begin
        // The device read must come from the write-back buffer
        host.drop(line);
        dev_read(op, 2, line);
        wait_op(op, 2000);
        lane.hold_writes = 1'b0;
        wait_idle("held write-back");
      end else begin
        wait_idle("write-back");
        host.drop(line);
        dev_read(op, 2, line);
        wait_op(op);
      end
      if (lane.writes_of(line) != writes_before + 1) begin
        tb_log::error($sformatf(
                      "RdOwn over dirty line %08h: %0d write-backs, expected one",
                      line,
                      lane.writes_of(
                          line
                      ) - writes_before
                      ));
      end else if (lane.read_mem(line) != model.get(line)) begin
        tb_log::error($sformatf(
                      "RdOwn over dirty line %08h wrote back other data:%s",
                      line,
                      data_diff(
                          lane.read_mem(line), model.get(line)
                      )
                      ));
      end
    end

    // The host writes the line and gives it back
    line = bank_line(535, 1);
    dev_write(op, 0, line, FULL_BE, random_data());
    wait_op(op);
    void'(host.request(OP_H_RDOWN, line, 4));
    wait_host(line);
    host.modify(line);
    void'(host.request(OP_H_DIRTYEVICT, line, 4));
    wait_host(line);
    dev_read(op, 3, line);
    wait_op(op);
  endtask

  // Design-review finding 1: WrLine merges under its mask
  task automatic test_host_wrline_partial();
    line_t line;
    bank_op op;
    int unsigned inv_before;
    wait_init();

    // Over a dirty bank line
    line = bank_line(540, 1);
    dev_write(op, 0, line, FULL_BE, random_data());
    wait_op(op);
    void'(host.request(OP_H_WRLINE, line, 4, random_be(), random_data()));
    wait_host(line);
    dev_read(op, 1, line);
    wait_op(op);

    // Over a host M copy: dirty snoop data fills the bytes outside the mask
    line = bank_line(541, 1);
    void'(host.request(OP_H_RDOWN, line, 4));
    wait_host(line);
    host.modify(line);
    void'(host.request(OP_H_WRLINE, line, 4, random_be(), random_data()));
    wait_host(line);
    if (!host.inv_seen.exists(line)) tb_log::error("WrLine over a host M copy sent no BISnpInv");
    dev_read(op, 1, line);
    wait_op(op);

    // Absent line: the rest of the line comes from memory
    line = bank_line(542, 1);
    void'(host.request(OP_H_WRLINE, line, 4, random_be(), random_data()));
    wait_host(line);
    dev_read(op, 1, line);
    wait_op(op);

    // Host S copy listed
    line = bank_line(543, 1);
    void'(host.request(OP_H_RDSHARED, line, 4));
    wait_host(line);
    void'(host.request(OP_H_WRLINE, line, 4, random_be(), random_data()));
    wait_host(line);
    if (!host.inv_seen.exists(line))
      tb_log::error("WrLine over a listed host S copy sent no BISnpInv");
    dev_read(op, 1, line);
    wait_op(op);

    // Full line on an absent line
    line = bank_line(544, 1);
    void'(host.request(OP_H_WRLINE, line, 4, FULL_BE, random_data()));
    wait_host(line);
    dev_read(op, 1, line);
    wait_op(op);

    // Bank S dirty with the host S
    line = bank_line(545, 1);
    dev_write(op, 0, line, FULL_BE, random_data());
    wait_op(op);
    void'(host.request(OP_H_RDSHARED, line, 4));
    wait_host(line);
    inv_before = host.inv_seen.exists(line) ? host.inv_seen[line] : 0;
    void'(host.request(OP_H_WRLINE, line, 4, random_be(), random_data()));
    wait_host(line);
    if ((host.inv_seen.exists(line) ? host.inv_seen[line] : 0) == inv_before) begin
      tb_log::error("WrLine over a bank S line with a host copy sent no BISnpInv");
    end
    dev_read(op, 1, line);
    wait_op(op);
  endtask

  // Line and way probes, flush and invalidate
  task automatic test_probe_flush();
    line_t dirty[6];
    line_t clean[3];
    line_t absent;
    line_t in_range;
    line_t out_of_range;
    line_t line;
    bank_op op;
    int unsigned reads_before;
    longint unsigned start;
    wait_init();
    for (int i = 0; i < 6; i++) begin
      dirty[i] = bank_line(560 + i, 2);
      dev_write(op, i % NUM_DEV_PORTS, dirty[i], i % 2 == 0 ? FULL_BE : random_be(), random_data());
    end
    for (int i = 0; i < 3; i++) begin
      clean[i] = bank_line(570 + i, 2);
      dev_read(op, i, clean[i]);
    end
    absent = bank_line(580, 2);
    wait_idle("setup");

    // One flush at a time, with its write-back's B held for a while
    foreach (dirty[i]) begin
      lane.hold_writes = 1'b1;
      void'(try_probe(OP_PRB_FLUSH_LINE, dirty[i]));
      start = cycle;
      while (!lane.busy(dirty[i], 1'b1) && cycle - start < 1000) tick();
      if (!lane.busy(dirty[i], 1'b1))
        tb_log::error($sformatf("flush of dirty line %08h wrote nothing back", dirty[i]));
      tick(100);
      if (probe_done_seen == probes_accepted) tb_log::error("probe_done before the write-back's B");
      lane.hold_writes = 1'b0;
      wait_probes();
      wait_idle("line flush");
      if (lane.read_mem(dirty[i]) != model.get(dirty[i])) begin
        tb_log::error($sformatf(
                      "flushed line %08h did not reach memory:%s",
                      dirty[i],
                      data_diff(
                          lane.read_mem(dirty[i]), model.get(dirty[i])
                      )
                      ));
      end
    end
    foreach (clean[i]) void'(try_probe(OP_PRB_FLUSH_LINE, clean[i]));
    void'(try_probe(OP_PRB_FLUSH_LINE, absent));
    wait_probes();
    wait_idle("clean flush");
    foreach (clean[i]) begin
      if (lane.writes_of(clean[i]) != 0) tb_log::count("clean line written back by a flush");
    end

    // Flushed lines are no longer cached
    foreach (dirty[i]) begin
      reads_before = lane.reads_of(dirty[i]);
      dev_read(op, 0, dirty[i]);
      wait_op(op);
      if (lane.reads_of(dirty[i]) == reads_before)
        tb_log::error($sformatf("line %08h still cached after its flush", dirty[i]));
    end

    // Way probes act only inside the flush range
    in_range = bank_line(590, 5);
    out_of_range = bank_line(590, 6);
    dev_write(op, 0, in_range, FULL_BE, random_data());
    dev_write(op, 1, out_of_range, FULL_BE, random_data());
    wait_idle("way setup");
    cfg.flush_lo = in_range;
    cfg.flush_hi = in_range;
    tick(2);
    for (int w = 0; w < BANK_WAYS; w++) void'(try_probe(OP_PRB_FLUSH_WAY, way_probe_line(590, w)));
    wait_probes();
    wait_idle("way flush");
    if (lane.writes_of(in_range) != 1)
      tb_log::error($sformatf(
                    "way flush wrote line %08h back %0d times", in_range, lane.writes_of(in_range)
                    ));
    else if (lane.read_mem(in_range) != model.get(in_range))
      tb_log::error("way flush wrote back other data");
    if (lane.writes_of(out_of_range) != 0)
      tb_log::error("way probe acted on a line outside the flush range");

    // Invalidate probes drop dirty data
    line = bank_line(595, 1);
    dev_write(op, 0, line, FULL_BE, random_data());
    wait_op(op);
    void'(try_probe(OP_PRB_INV_LINE, line));
    wait_probes();
    wait_idle("line invalidate");
    if (lane.writes_of(line) != 0) tb_log::error("invalidate probe wrote the line back");
    model.set_value(line, lane.read_mem(line));
    dev_read(op, 0, line);
    wait_op(op);

    line = bank_line(596, 1);
    dev_write(op, 0, line, FULL_BE, random_data());
    wait_op(op);
    cfg.flush_lo = line;
    cfg.flush_hi = line;
    tick(2);
    for (int w = 0; w < BANK_WAYS; w++) void'(try_probe(OP_PRB_INV_WAY, way_probe_line(596, w)));
    wait_probes();
    wait_idle("way invalidate");
    if (lane.writes_of(line) != 0) tb_log::error("invalidate way probe wrote the line back");
    model.set_value(line, lane.read_mem(line));
    dev_read(op, 0, line);
    wait_op(op);
    cfg.flush_lo = '0;
    cfg.flush_hi = '1;
  endtask

  // Per-tenant way masks, seen through misses and way probes
  task automatic test_way_mask();
    line_t first;
    line_t second;
    line_t other;
    line_t probed;
    line_t lines[5];
    bank_op op;
    int unsigned fills_before;
    int unsigned fills_after;
    wait_init();
    first = bank_line(610, 1);
    second = bank_line(610, 2);
    other = bank_line(610, 3);
    cfg.way_mask[8] = 16'h0010;
    cfg.way_mask[9] = 16'hFFEF;
    tick(2);
    dev_read(op, 0, other, 9);
    wait_op(op);
    for (int k = 0; k < 6; k++) begin
      dev_read(op, 0, first, 8);
      wait_op(op);
      dev_read(op, 1, other, 9);
      wait_op(op);
      dev_read(op, 2, second, 8);
      wait_op(op);
      dev_read(op, 3, other, 9);
      wait_op(op);
    end
    if (lane.reads_of(first) != 6 || lane.reads_of(second) != 6) begin
      tb_log::error($sformatf(
                    "tenant with a one-way mask: %0d and %0d fills for 6 reads each of two lines in one set",
                    lane.reads_of(
                        first
                    ),
                    lane.reads_of(
                        second
                    )
                    ));
    end
    if (lane.reads_of(other) != 1) begin
      tb_log::error($sformatf(
                    "line of another tenant was filled %0d times; a one-way tenant evicted it",
                    lane.reads_of(
                        other
                    )
                    ));
    end

    // Way probes find the line in its tenant's way
    probed = bank_line(610, 4);
    dev_write(op, 0, probed, FULL_BE, random_data(), 8);
    wait_op(op);
    cfg.flush_lo = probed;
    cfg.flush_hi = probed;
    tick(2);
    for (int w = 0; w < BANK_WAYS; w++) begin
      if (w != 4) void'(try_probe(OP_PRB_FLUSH_WAY, way_probe_line(610, w)));
    end
    wait_probes();
    wait_idle("other ways");
    if (lane.writes_of(probed) != 0)
      tb_log::error("line of a tenant with mask 0x0010 was found outside way 4");
    dev_read(op, 1, probed, 8);
    wait_op(op);
    if (lane.reads_of(probed) != 0) tb_log::error("probe of another way removed the line");
    void'(try_probe(OP_PRB_FLUSH_WAY, way_probe_line(610, 4)));
    wait_probes();
    wait_idle("own way");
    if (lane.writes_of(probed) != 1)
      tb_log::error("line of a tenant with mask 0x0010 is not in way 4");
    cfg.flush_lo = '0;
    cfg.flush_hi = '1;

    // Four ways never hold five lines
    cfg.way_mask[10] = 16'h0F00;
    tick(2);
    for (int i = 0; i < 5; i++) lines[i] = bank_line(620, 1 + i);
    foreach (lines[i]) begin
      dev_read(op, 0, lines[i], 10);
      wait_op(op);
    end
    for (int pass = 0; pass < 3; pass++) begin
      fills_before = 0;
      foreach (lines[i]) fills_before += lane.reads_of(lines[i]);
      foreach (lines[i]) begin
        dev_read(op, 1, lines[i], 10);
        wait_op(op);
      end
      fills_after = 0;
      foreach (lines[i]) fills_after += lane.reads_of(lines[i]);
      if (fills_after == fills_before)
        tb_log::error("tenant with a four-way mask held five lines of one set");
    end
  endtask
endclass
