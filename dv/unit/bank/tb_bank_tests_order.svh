// Reset, replay order and probe tests

class tb_order_tests extends tb_flip_tests;

  function new(virtual tb_bank_bus_if bus, int unsigned bank_id);
    super.new(bus, bank_id);
  endfunction

  virtual task automatic run_test();
    case (test_name)
      "reset_mid": test_reset_mid();
      "m3_replay_fill_order": test_m3_replay_fill_order();
      "probe_inv": test_probe_inv();
      "probe_way": test_probe_way();
      default: super.run_test();
    endcase
  endtask

  // Starts a reset of the given length and queues one device request, which is presented
  // from the second reset cycle on and so also in the first cycle after init_done
  task automatic reset_with_request(input int unsigned length, output bank_op first);
    line_t line;
    reset_left = length;
    present_in_reset = 1'b1;
    while (bus.rst_n !== 1'b0) tick();
    line = dev_lines[pick(dev_lines.size())];
    first = try_device(
        chance(
            50
        ),
        pick(
            NUM_DEV_PORTS
        ),
        line,
        tenant_t'(pick(
            4
        )),
        chance(
            50
        ) ? FULL_BE : random_be(),
        random_data()
    );
  endtask

  // Reset in mid-traffic (+RESETS rounds), once also during the post-reset sweep
  task automatic test_reset_mid();
    bank_op first;
    int unsigned rounds;
    int unsigned lines_before;
    setup_random(1'b1);
    rounds = arg("RESETS", 5);
    wait_init();
    for (int round = 0; round < rounds; round++) begin
      dev_ops_target = '1;
      dev_active = 1'b1;
      host_active = 1'b1;
      tick($urandom_range(300, 2500));
      dev_active  = 1'b0;
      host_active = 1'b0;

      reset_with_request($urandom_range(2, 16), first);
      if (round == 1) begin
        // A second reset while the bank is still clearing its arrays
        while (bus.rst_n !== 1'b1) tick();
        tick($urandom_range(10, BANK_SETS / 2));
        if (init_seen) tb_log::error("init_done rose before the sweep could have finished");
        reset_with_request($urandom_range(2, 16), first);
        tb_log::count("resets during the sweep");
      end
      while (bus.rst_n !== 1'b1) tick();
      wait_init();
      wait_op(first);
      present_in_reset = 1'b0;
      tb_log::info($sformatf(
                   "first request accepted %0d cycles after init_done: %s",
                   longint'(first.accept_cycle) - longint'(init_cycle),
                   first.describe()
                   ));
      if (first.accept_cycle == init_cycle) tb_log::count("first request taken with init_done");

      // Every line reads back as memory left it, before any other traffic
      lines_before = model.versions.size();
      readback();
      wait_idle("after reset");
      if (model.versions.size() != lines_before) tb_log::error("testbench: read-back added lines");
    end
    run_traffic(dev_ops_issued + arg("OPS", 2000));
  endtask

  // Pipeline-model counterexample M3: a write that replays for a way must stay ahead of a
  // younger same-ID write when the fill of another line wakes it
  task automatic test_m3_replay_fill_order();
    line_t x;
    line_t y;
    bank_op read_y;
    bank_op first;
    bank_op second;
    bank_op check;
    be_t first_be;
    be_t second_be;
    data_t second_data;
    int offset;
    longint unsigned start;
    wait_init();
    cfg.way_mask[7] = 16'h0001;
    lane.lat_min = 2;
    lane.lat_max = 4;
    first_be = '0;
    second_be = '0;
    for (int i = 0; i < 32; i++) first_be[i] = 1'b1;
    for (int i = 16; i < 48; i++) second_be[i] = 1'b1;
    for (int k = 0; k < 16; k++) begin
      x = bank_line(740 + k, 1);
      y = bank_line(740 + k, 2);
      offset = k / 2 - 4;

      // Y's fill holds the tenant's only way
      lane.hold_reads = 1'b1;
      dev_read(read_y, 0, y, 7);
      start = cycle;
      while (!lane.busy(y, 1'b0) && cycle - start < 1000) tick();
      if (!lane.busy(y, 1'b0)) tb_log::error($sformatf("no fill for line %08h", y));

      dev_write(first, 1, x, k % 2 == 0 ? FULL_BE : first_be, random_data(), 7);
      wait_accepted(first);
      tick(6);
      second_data = random_data();
      if (offset < 0) begin
        dev_write(second, 1, x, second_be, second_data, 7);
        tick(-offset);
        lane.hold_reads = 1'b0;
      end else begin
        lane.hold_reads = 1'b0;
        tick(offset);
        dev_write(second, 1, x, second_be, second_data, 7);
      end
      wait_op(first);
      wait_op(second);
      wait_op(read_y);
      dev_read(check, 2, x, 7);
      wait_op(check);
      if (check.answered && !check.got_err && check.got_data[383:128] != second_data[383:128]) begin
        tb_log::error(
            $sformatf(
            "line %08h (fill offset %0d): the older write landed over the newer one", x, offset));
      end
      wait_idle("replay step");
    end
  endtask

  // Invalidate line probes: dirty, clean, absent, host-held and racing a write
  task automatic test_probe_inv();
    line_t dirty;
    line_t clean;
    line_t absent;
    line_t shared;
    line_t owned;
    line_t line;
    bank_op op;
    bank_op write;
    int unsigned reads_before;
    int unsigned snoops_before;
    wait_init();

    // Dirty, clean and absent lines
    dirty  = bank_line(770, 1);
    clean  = bank_line(771, 1);
    absent = bank_line(772, 1);
    dev_write(op, 0, dirty, FULL_BE, random_data());
    dev_read(op, 1, clean);
    wait_idle("setup");
    void'(try_probe(OP_PRB_INV_LINE, dirty));
    void'(try_probe(OP_PRB_INV_LINE, clean));
    void'(try_probe(OP_PRB_INV_LINE, absent));
    wait_probes();
    wait_idle("invalidate");
    if (lane.writes_of(dirty) != 0) tb_log::error("invalidate probe wrote a dirty line back");
    model.set_value(dirty, lane.read_mem(dirty));
    model.set_value(absent, lane.read_mem(absent));
    reads_before = lane.reads_of(dirty) + lane.reads_of(clean);
    dev_read(op, 2, dirty);
    wait_op(op);
    dev_read(op, 3, clean);
    wait_op(op);
    if (lane.reads_of(dirty) + lane.reads_of(clean) != reads_before + 2) begin
      tb_log::error("a line was still cached after its invalidate probe");
    end

    // Host copies are not touched: a bank S dirty line with a host S copy, and a host E line
    shared = bank_line(773, 1);
    owned  = bank_line(774, 1);
    dev_write(op, 0, shared, FULL_BE, random_data());
    wait_op(op);
    void'(host.request(OP_H_RDSHARED, shared, 4));
    wait_host(shared);
    void'(host.request(OP_H_RDOWN, owned, 4));
    wait_host(owned);
    host.modify(owned);
    snoops_before = snoops_of(shared) + snoops_of(owned);
    void'(try_probe(OP_PRB_INV_LINE, shared));
    void'(try_probe(OP_PRB_INV_LINE, owned));
    wait_probes();
    wait_idle("host-held invalidate");
    if (snoops_of(shared) + snoops_of(owned) != snoops_before) begin
      tb_log::error("an invalidate probe snooped the host");
    end
    if (host.state_of(owned) != HOST_M) tb_log::error("the host lost its M line to a probe");
    model.set_value(shared, lane.read_mem(shared));
    void'(host.request(OP_H_CLEANEVICT, shared, 4));
    wait_host(shared);
    void'(host.request(OP_H_DIRTYEVICT, owned, 4));
    wait_host(owned);
    dev_read(op, 1, shared);
    wait_op(op);
    dev_read(op, 1, owned);
    wait_op(op);

    // A write miss and an invalidate meet in arrival order
    for (int k = 0; k < 4; k++) begin
      line = bank_line(775 + k, 1);
      lane.hold_reads = 1'b1;
      if (k % 2 == 0) begin
        dev_write(write, 0, line, random_be(), random_data());
        wait_accepted(write);
        void'(try_probe(OP_PRB_INV_LINE, line));
        tick(30);
        lane.hold_reads = 1'b0;
        wait_probes();
        wait_idle("write then invalidate");
        if (lane.writes_of(line) != 0)
          tb_log::error("invalidate after a write wrote the line back");
        model.set_value(line, lane.read_mem(line));
      end else begin
        void'(try_probe(OP_PRB_INV_LINE, line));
        dev_write(write, 0, line, random_be(), random_data());
        tick(30);
        lane.hold_reads = 1'b0;
        wait_probes();
        wait_idle("invalidate then write");
      end
      dev_read(op, 2, line);
      wait_op(op);
    end
  endtask

  // Way probes, flush and invalidate, against a flush range inside one set
  task automatic test_probe_way();
    line_t lines[12];
    line_t neighbours[2];
    bit cached[12];
    bit in_range[12];
    bank_op op;
    int unsigned reads_before;
    int unsigned done_before;
    int unsigned dirty_inside;
    wait_init();
    for (int i = 0; i < 12; i++) begin
      lines[i] = bank_line(780, 20 + 2 * i);
      if (i % 3 == 2) dev_read(op, i % NUM_DEV_PORTS, lines[i]);
      else
        dev_write(op, i % NUM_DEV_PORTS, lines[i], i % 2 == 0 ? FULL_BE : random_be(),
                  random_data());
    end
    for (int i = 0; i < 2; i++) begin
      neighbours[i] = bank_line(781, 27 + i);
      dev_write(op, 0, neighbours[i], FULL_BE, random_data());
    end
    wait_idle("setup");
    foreach (lines[i]) begin
      reads_before = lane.reads_of(lines[i]);
      dev_read(op, 0, lines[i]);
      wait_op(op);
      cached[i] = lane.reads_of(lines[i]) == reads_before;
    end
    wait_idle("cached check");

    // Flush the ways of lines 3 to 8, boundaries included, with the write-backs held
    cfg.flush_lo = lines[3];
    cfg.flush_hi = lines[8];
    dirty_inside = 0;
    foreach (lines[i]) begin
      in_range[i] = i >= 3 && i <= 8;
      if (in_range[i] && cached[i] && i % 3 != 2) dirty_inside++;
    end
    tick(2);
    lane.hold_writes = 1'b1;
    done_before = probe_done_seen;
    for (int w = 0; w < BANK_WAYS; w++) void'(try_probe(OP_PRB_FLUSH_WAY, way_probe_line(780, w)));
    tick(150);
    if (dirty_inside != 0 && probe_done_seen - done_before >= BANK_WAYS) begin
      tb_log::error("every way probe was done before its write-back's B");
    end
    lane.hold_writes = 1'b0;
    wait_probes();
    wait_idle("way flush");
    foreach (lines[i]) begin
      if (!cached[i]) continue;
      if (in_range[i] && i % 3 != 2) begin
        if (lane.writes_of(lines[i]) != 1) begin
          tb_log::error($sformatf(
                        "dirty line %08h inside the range written back %0d times",
                        lines[i],
                        lane.writes_of(
                            lines[i]
                        )
                        ));
        end else if (lane.read_mem(lines[i]) != model.get(lines[i])) begin
          tb_log::error($sformatf("way flush wrote other data for line %08h", lines[i]));
        end
      end else if (lane.writes_of(lines[i]) != 0) begin
        tb_log::error($sformatf(
                      "way flush wrote back line %08h (%s the range)",
                      lines[i],
                      in_range[i] ? "clean, inside" : "outside"
                      ));
      end
    end
    foreach (neighbours[i]) begin
      if (lane.writes_of(neighbours[i]) != 0)
        tb_log::error("way probes of one set wrote back a line of another set");
    end
    foreach (lines[i]) begin
      if (!cached[i]) continue;
      reads_before = lane.reads_of(lines[i]);
      dev_read(op, 1, lines[i]);
      wait_op(op);
      if (in_range[i] && lane.reads_of(lines[i]) == reads_before)
        tb_log::error($sformatf("line %08h inside the range is still cached", lines[i]));
      if (!in_range[i] && lane.reads_of(lines[i]) != reads_before)
        tb_log::error($sformatf("line %08h outside the range was removed", lines[i]));
    end
    wait_idle("after way flush");

    // Invalidate exactly lines 1 and 2; line 0 just below keeps its dirty data
    for (int i = 0; i < 3; i++) begin
      dev_write(op, 2, lines[i], FULL_BE, random_data());
      wait_op(op);
    end
    cfg.flush_lo = lines[1];
    cfg.flush_hi = lines[2];
    tick(2);
    for (int w = 0; w < BANK_WAYS; w++) void'(try_probe(OP_PRB_INV_WAY, way_probe_line(780, w)));
    wait_probes();
    wait_idle("way invalidate");
    for (int i = 0; i < 3; i++) begin
      if (lane.writes_of(lines[i]) != 0) begin
        tb_log::error($sformatf("invalidate way probes wrote line %08h back", lines[i]));
      end
    end
    model.set_value(lines[1], lane.read_mem(lines[1]));
    model.set_value(lines[2], lane.read_mem(lines[2]));
    for (int i = 0; i < 3; i++) begin
      dev_read(op, 3, lines[i]);
      wait_op(op);
    end

    // An empty range (low above high) touches nothing
    cfg.flush_lo = lines[6];
    cfg.flush_hi = lines[5];
    tick(2);
    for (int w = 0; w < BANK_WAYS; w++) void'(try_probe(OP_PRB_FLUSH_WAY, way_probe_line(780, w)));
    wait_probes();
    wait_idle("empty range");
    if (lane.writes_of(lines[0]) != 0) tb_log::error("a way probe with an empty range acted");
    cfg.flush_lo = '0;
    cfg.flush_hi = '1;
  endtask
endclass
