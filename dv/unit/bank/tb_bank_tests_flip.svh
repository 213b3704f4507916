// Page bias and bias flips: host requests to device-biased pages, parking under the fence,
// flip probes and a flip with the replay queue full

class tb_flip_tests extends tb_buffer_tests;

  function new(virtual tb_bank_bus_if bus, int unsigned bank_id);
    super.new(bus, bank_id);
  endfunction

  virtual task automatic run_test();
    case (test_name)
      "flip_host_hit": test_flip_host_hit();
      "flip_host_miss": test_flip_host_miss();
      "flip_host_wbb": test_flip_host_wbb();
      "flip_park": test_flip_park();
      "flip_probes": test_flip_probes();
      "flip_park_full": test_flip_park_full();
      "flip_park_overflow": test_flip_park_overflow();
      "flip_random": test_flip_random();
      "flip_reset": test_flip_reset();
      "flip_bias_error": test_flip_bias_error();
      "flip_park_reserved": test_flip_park_reserved();
      default: super.run_test();
    endcase
  endtask

  // A page away from the other tests' lines, and its lines in this bank
  function logic [PAGE_W-1:0] test_page(int unsigned index);
    return PAGE_W'(32'h4_1000 + 32'h101 * index + $urandom_range(15) * 32'h1_0000);
  endfunction

  function void expect_true(bit condition, string what);
    if (!condition) tb_log::error(what);
  endfunction

  // The reference model expects GO_ERR only for a failed fill, so a host request whose
  // flips are made to fail is marked once the model has taken it
  task automatic expect_flip_error(bank_op op);
    wait_accepted(op);
    op.expect_err = 1'b1;
  endtask

  task automatic wait_flips_done(int unsigned limit = 20000);
    longint unsigned start;
    start = cycle;
    while (flip_busy()) begin
      if (cycle - start > limit) begin
        tb_log::error($sformatf("flip still running after %0d cycles", limit));
        dump_state();
        return;
      end
      tick();
    end
  endtask

  // Host requests that hit bank copies of a device-biased page: the bank asks for the flip,
  // and after the wake the requests hit the copies that the flip marked host-biased
  task automatic test_flip_host_hit();
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    bank_op op;
    int unsigned reads_before[2];
    wait_init();
    flip_auto = 1'b1;
    page = test_page(0);
    page_lines(page, lines);
    lane.device_pages[page] = 1'b1;

    dev_read(op, 0, lines[0]);
    wait_op(op);
    dev_write(op, 1, lines[1], random_be(), random_data());
    wait_op(op);
    reads_before[0] = lane.reads_of(lines[0]);
    reads_before[1] = lane.reads_of(lines[1]);

    void'(host.request(OP_H_RDSHARED, lines[0], 4));
    void'(host.request(OP_H_RDOWN, lines[1], 5));
    wait_host(lines[0]);
    wait_host(lines[1]);
    wait_flips_done();

    expect_true(host_bias_faults != 0, "no HOST_BIAS for host hits on a device-biased page");
    expect_true(flips_done != 0, "no flip ran");
    expect_true(!lane.device_pages.exists(page), "page is still device-biased");
    for (int i = 0; i < 2; i++) begin
      if (lane.reads_of(lines[i]) != reads_before[i]) begin
        tb_log::error($sformatf("line %08h was read from memory again after its flip", lines[i]));
      end
    end
  endtask

  // Host misses to a device-biased page park in their trackers and go again after the wake.
  // Fills return while the fence waits, so every request learns device bias first.
  task automatic test_flip_host_miss();
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    wait_init();
    flip_auto = 1'b1;
    fence_delay = 300;
    lane.lat_min = 30;
    lane.lat_max = 30;
    page = test_page(1);
    page_lines(page, lines);
    lane.device_pages[page] = 1'b1;

    void'(host.request(OP_H_RDSHARED, lines[0], 4));
    void'(host.request(OP_H_RDOWN, lines[1], 5));
    void'(host.request(OP_H_WRLINE, lines[2], 4, random_be(), random_data()));
    void'(host.request(OP_H_WRLINE, lines[3], 5, FULL_BE, random_data()));
    for (int i = 0; i < 4; i++) wait_host(lines[i]);
    wait_flips_done();

    expect_true(host_bias_faults != 0, "no HOST_BIAS for host misses to a device-biased page");
    for (int i = 0; i < 3; i++) begin
      if (lane.reads_of(lines[i]) != 2) begin
        tb_log::error($sformatf(
                      "line %08h: %0d memory reads, expected one before and one after the flip",
                      lines[i],
                      lane.reads_of(
                          lines[i]
                      )
                      ));
      end
    end
    if (lane.reads_of(lines[3]) != 0 || lane.bias_reads_of(lines[3]) != 2) begin
      tb_log::error($sformatf(
                    "full-line WrLine %08h: %0d memory reads and %0d bias reads, expected 0 and 2",
                    lines[3],
                    lane.reads_of(
                        lines[3]
                    ),
                    lane.bias_reads_of(
                        lines[3]
                    )
                    ));
    end

    // A device read of the WrLine lines sees the host's data
    for (int i = 2; i < 4; i++) begin
      bank_op op;
      dev_read(op, i, lines[i]);
      wait_op(op);
    end
  endtask

  // Misses filled from the write-back buffer learn the bias from a bias-only lane read, and
  // a host hit on a line of unknown bias moves the line out and runs as a miss
  task automatic test_flip_host_wbb();
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    line_t host_line;
    line_t clean_line;
    bank_op op;
    bank_op flush;
    int unsigned faults_before;
    wait_init();
    flip_auto = 1'b1;
    page = test_page(2);
    page_lines(page, lines);
    lane.device_pages[page] = 1'b1;

    // Device-biased page, data held in the buffer by a write-back that has no B yet
    lane.hold_writes = 1'b1;
    dev_write(op, 0, lines[0], FULL_BE, random_data());
    wait_op(op);
    flush = try_probe(OP_PRB_FLUSH_LINE, lines[0]);
    wait_accepted(flush);
    wait_write_back(lines[0], 1);
    void'(host.request(OP_H_RDSHARED, lines[0], 4));
    wait_host(lines[0]);
    wait_flips_done();
    if (lane.reads_of(lines[0]) != 0 || lane.bias_reads_of(lines[0]) != 2) begin
      tb_log::error($sformatf(
                    "buffered line %08h: %0d memory reads and %0d bias reads, expected 0 and 2",
                    lines[0],
                    lane.reads_of(
                        lines[0]
                    ),
                    lane.bias_reads_of(
                        lines[0]
                    )
                    ));
    end
    expect_true(host_bias_faults != 0, "no HOST_BIAS for a buffered line of a device-biased page");
    lane.hold_writes = 1'b0;
    wait_probes();

    // Host-biased page: a dirty line of unknown bias leaves through the buffer
    faults_before = host_bias_faults;
    host_line = bank_line(700, 5);
    dev_write(op, 0, host_line, FULL_BE, random_data());
    wait_op(op);
    void'(host.request(OP_H_RDSHARED, host_line, 4));
    wait_host(host_line);
    wait_write_back(host_line, 1);
    expect_true(lane.writes_of(host_line) == 1, $sformatf(
                "dirty line %08h of unknown bias was not written back", host_line));
    expect_true(lane.bias_reads_of(host_line) == 1 && lane.reads_of(host_line) == 0, $sformatf(
                "line %08h: %0d bias reads and %0d memory reads, expected 1 and 0",
                host_line,
                lane.bias_reads_of(
                    host_line
                ),
                lane.reads_of(
                    host_line
                )
                ));

    // A clean line of unknown bias (filled from the buffer) is dropped and read again
    clean_line = bank_line(701, 5);
    lane.hold_writes = 1'b1;
    dev_write(op, 0, clean_line, FULL_BE, random_data());
    wait_op(op);
    flush = try_probe(OP_PRB_FLUSH_LINE, clean_line);
    wait_accepted(flush);
    wait_write_back(clean_line, 1);
    dev_read(op, 1, clean_line);
    wait_op(op);
    lane.hold_writes = 1'b0;
    wait_probes();
    void'(host.request(OP_H_RDOWN, clean_line, 5));
    wait_host(clean_line);
    expect_true(lane.reads_of(clean_line) == 1, $sformatf(
                "clean line %08h of unknown bias: %0d memory reads, expected 1",
                clean_line,
                lane.reads_of(
                    clean_line
                )
                ));
    expect_true(host_bias_faults == faults_before, "HOST_BIAS on a host-biased page");
  endtask

  // Under the fence, device misses and writes to shared lines wait for the wake, and device
  // hits on exclusive or modified lines go on
  task automatic test_flip_park();
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    bank_op op;
    bank_op parked[$];
    bank_op passing[$];
    wait_init();
    page = test_page(3);
    page_lines(page, lines);

    // lines[0] shared with the host, lines[1] exclusive, lines[2] modified
    dev_read(op, 0, lines[0]);
    wait_op(op);
    void'(host.request(OP_H_RDSHARED, lines[0], 4));
    wait_host(lines[0]);
    dev_read(op, 1, lines[1]);
    wait_op(op);
    dev_write(op, 2, lines[2], random_be(), random_data());
    wait_op(op);

    fence_delay = 300;
    start_flip(page, 1'b1);
    tick(3);
    dev_write(op, 0, lines[0], random_be(), random_data());
    parked.push_back(op);
    dev_read(op, 1, lines[3]);
    parked.push_back(op);
    dev_write(op, 2, lines[4], random_be(), random_data());
    parked.push_back(op);
    dev_write(op, 3, lines[5], FULL_BE, random_data());
    parked.push_back(op);
    dev_read(op, 0, lines[1]);
    passing.push_back(op);
    dev_write(op, 1, lines[1], random_be(), random_data());
    passing.push_back(op);
    dev_read(op, 2, lines[2]);
    passing.push_back(op);
    dev_write(op, 3, lines[2], FULL_BE, random_data());
    passing.push_back(op);
    tick(150);

    expect_true(fenced(lines[0]), "fence dropped before the test checked the parked requests");
    foreach (passing[i]) begin
      expect_true(passing[i].answered, $sformatf(
                  "hit under the fence not answered: %s", passing[i].describe()));
    end
    foreach (parked[i]) begin
      expect_true(!parked[i].answered, $sformatf(
                  "request answered under the fence: %s", parked[i].describe()));
    end
    foreach (parked[i]) wait_op(parked[i]);
    foreach (parked[i]) begin
      expect_true(parked[i].answer_cycle > wake_cycle, $sformatf(
                  "parked request answered before the wake: %s", parked[i].describe()));
    end
    wait_flips_done();
    expect_true(host.state_of(lines[0]) == HOST_I, "host kept its copy through a flip to device");
    expect_true(lane.device_pages.exists(page), "page did not become device-biased");
  endtask

  // Flip probes: to device bias a dirty host copy is snooped back and written back, and a
  // bank copy is marked device-biased; back to host bias the copy is marked host-biased
  task automatic test_flip_probes();
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    bank_op op;
    int unsigned reads_before;
    int unsigned done_before;
    wait_init();
    page = test_page(4);
    page_lines(page, lines);

    void'(host.request(OP_H_RDOWN, lines[0], 4));
    wait_host(lines[0]);
    host.modify(lines[0]);
    void'(host.request(OP_H_RDSHARED, lines[2], 5));
    wait_host(lines[2]);
    dev_read(op, 0, lines[1]);
    wait_op(op);

    done_before = probe_done_seen;
    start_flip(page, 1'b1);
    wait_flips_done();
    expect_true(
        probe_done_seen - done_before == lines.size(), $sformatf(
        "%0d probe_done pulses for %0d flip probes", probe_done_seen - done_before, lines.size()));
    expect_true(host.state_of(lines[0]) == HOST_I && host.state_of(lines[2]) == HOST_I,
                "host copies survived a flip to device");
    expect_true(host.inv_seen.exists(lines[0]) && host.inv_seen.exists(lines[2]),
                "flip to device sent no BISnpInv");
    wait_write_back(lines[0], 1);
    expect_true(lane.writes_of(lines[0]) == 1, "dirty host data was not written back");
    dev_read(op, 1, lines[0]);
    wait_op(op);

    // The bank copy of lines[1] now says device: a host hit asks for the flip back
    flip_auto = 1'b1;
    reads_before = lane.reads_of(lines[1]);
    void'(host.request(OP_H_RDSHARED, lines[1], 4));
    wait_host(lines[1]);
    wait_flips_done();
    expect_true(host_bias_faults == 1, $sformatf(
                "%0d HOST_BIAS faults, expected 1", host_bias_faults));
    expect_true(lane.reads_of(lines[1]) == reads_before,
                "host request after the flip back did not hit the bank copy");
    expect_true(!lane.device_pages.exists(page), "page did not go back to host bias");
  endtask

  // Device misses to two lines hold MSHRs, reads of one of them fill the replay queue, and a
  // host request to the page starts a flip whose probes must still get in
  task automatic test_flip_park_full();
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    bank_op op;
    bank_op reads[$];
    bank_op head;
    int unsigned stalled;
    wait_init();
    flip_auto = 1'b1;
    fence_delay = 20;
    page = test_page(5);
    page_lines(page, lines);
    lane.device_pages[page] = 1'b1;

    dev_read(op, 0, lines[0]);
    wait_op(op);
    lane.hold_reads = 1'b1;
    dev_read(op, 1, lines[1]);
    reads.push_back(op);
    dev_read(op, 2, lines[2]);
    reads.push_back(op);
    tick(20);

    void'(host.request(OP_H_RDSHARED, lines[0], 4));
    while (!fenced(lines[0])) tick();
    for (int i = 0; i < 40; i++) begin
      dev_read(op, i % NUM_DEV_PORTS, lines[1]);
      reads.push_back(op);
    end

    // The queue is full once the bank has room only for probes, or once one request
    // waits at the port, for many cycles
    stalled = 0;
    head = null;
    for (int i = 0; i < 2000 && stalled < 40; i++) begin
      tick();
      if (bus.probe_only_now === 1'b1 && issue_q.size() != 0) begin
        stalled++;
      end else if (presented != null && presented == head) begin
        stalled++;
      end else begin
        head = presented;
        stalled = 0;
      end
    end
    expect_true(stalled == 40, "the replay queue never filled up");

    tick(300);
    lane.hold_reads = 1'b0;
    foreach (reads[i]) wait_op(reads[i]);
    wait_host(lines[0]);
    wait_flips_done();
    expect_true(flips_done != 0, "no flip ran");
  endtask

  // More device misses to a fenced page than the replay queue holds, on lines with no
  // transaction in flight. They park until the bank has room only for probes, and the flip
  // probes must then get past the reads still waiting at the port.
  task automatic test_flip_park_overflow();
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    bank_op op;
    bank_op reads[$];
    bit full;
    wait_init();
    cycle_limit = 30000;
    page = test_page(6);
    page_lines(page, lines);
    fence_delay = 100;
    start_flip(page, 1'b1);
    while (!fenced(lines[0])) tick();
    for (int i = 0; i < 40; i++) begin
      dev_read(op, i % NUM_DEV_PORTS, lines[i%2]);
      reads.push_back(op);
    end
    full = 1'b0;
    for (int i = 0; i < 200 && !full; i++) begin
      tick();
      full = bus.probe_only_now === 1'b1 && issue_q.size() != 0;
    end
    expect_true(full, "the replay queue never filled up");
    foreach (reads[i]) wait_op(reads[i], 10000);
    wait_flips_done();
  endtask

  // Random device and host traffic on a few pages while flips run both ways, some started
  // by software and the rest asked for by host requests. Device and host use different
  // lines of each page; +PAGES, +OPS
  function void setup_flip_pages(int unsigned page_count, ref logic [PAGE_W-1:0] pages[$]);
    line_t lines[$];
    for (int p = 0; p < page_count; p++) begin
      pages.push_back(test_page(16 + p));
      page_lines(pages[p], lines);
      for (int i = 0; i < lines.size(); i++) begin
        if (i % 2 == 0) dev_lines.push_back(lines[i]);
        else host.lines.push_back(lines[i]);
      end
      if (p % 2 == 0) lane.device_pages[pages[p]] = 1'b1;
    end
    flip_auto = 1'b1;
    fence_delay = 8;
    lane.lat_min = 4;
    lane.lat_max = 80;
    lane.ready_pct = 85;
    host.req_pct = 20;
    host.mod_pct = 10;
    host.drop_pct = 2;
  endfunction

  // Traffic for about the given number of cycles, with a software flip whenever none runs
  task automatic flip_traffic(ref logic [PAGE_W-1:0] pages[$], input int unsigned cycles,
                              inout int unsigned software_flips);
    longint unsigned start;
    start = cycle;
    dev_ops_target = '1;
    dev_active = 1'b1;
    host_active = 1'b1;
    while (cycle - start < cycles) begin
      tick($urandom_range(600, 200));
      if (!flip_busy()) begin
        start_flip(pages[pick(pages.size())], chance(50));
        software_flips++;
      end
    end
    dev_active  = 1'b0;
    host_active = 1'b0;
  endtask

  task automatic test_flip_random();
    logic [PAGE_W-1:0] pages[$];
    int unsigned software_flips;
    setup_flip_pages(arg("PAGES", 4), pages);
    wait_init();
    software_flips = 0;
    dev_ops_target = arg("OPS", 4000);
    dev_active = 1'b1;
    host_active = 1'b1;
    while (dev_ops_issued < dev_ops_target) begin
      tick($urandom_range(600, 200));
      if (!flip_busy()) begin
        start_flip(pages[pick(pages.size())], chance(50));
        software_flips++;
      end
    end
    dev_active  = 1'b0;
    host_active = 1'b0;
    wait_flips_done(50000);
    tb_log::info($sformatf(
                 "%0d software flips, %0d flips asked for by the bank, %0d flips done",
                 software_flips,
                 flip_requests,
                 flips_done
                 ));
    expect_true(flip_requests != 0, "no host request asked for a flip");
    expect_true(tb_log::seen("snoop BISnpInv") != 0, "no flip to device found a host copy");
  endtask

  // Resets in the middle of flips and parked requests, then a read-back of every line
  task automatic test_flip_reset();
    logic [PAGE_W-1:0] pages[$];
    int unsigned software_flips;
    int unsigned mid_flip;
    setup_flip_pages(4, pages);
    wait_init();
    software_flips = 0;
    mid_flip = 0;
    for (int round = 0; round < arg("RESETS", 4); round++) begin
      flip_traffic(pages, $urandom_range(3000, 800), software_flips);

      // Reset a few cycles into a flip, under traffic
      dev_active  = 1'b1;
      host_active = 1'b1;
      if (!flip_busy()) start_flip(pages[pick(pages.size())], chance(50));
      tick($urandom_range(60, 2));
      if (flip_state != FLIP_IDLE) mid_flip++;
      do_reset($urandom_range(2, 16));
      dev_active  = 1'b0;
      host_active = 1'b0;
      wait_init();
      readback();
      wait_idle("after reset");
    end
    tb_log::info($sformatf("%0d of %0d resets during a flip", mid_flip, arg("RESETS", 4)));
    tb_log::count("resets during a flip", mid_flip);
  endtask

  // A bias-only read that fails is answered like a failed fill: GO_ERR and FILL_ERR
  task automatic test_flip_bias_error();
    line_t  line;
    bank_op op;
    bank_op flush;
    bank_op request;
    wait_init();
    line = bank_line(705, 11);
    lane.hold_writes = 1'b1;
    dev_write(op, 0, line, FULL_BE, random_data());
    wait_op(op);
    flush = try_probe(OP_PRB_FLUSH_LINE, line);
    wait_accepted(flush);
    wait_write_back(line, 1);

    lane.fail_fill[line] = 1'b1;
    model.fill_fails[line] = 1'b1;
    request = host.request(OP_H_RDSHARED, line, 4);
    wait_host(line);
    expect_true(request.got_err, "failed bias-only read did not end in GO_ERR");
    expect_true(lane.bias_reads_of(line) == 1 && lane.reads_of(line) == 0, $sformatf(
                "line %08h: %0d bias reads and %0d memory reads, expected 1 and 0",
                line,
                lane.bias_reads_of(
                    line
                ),
                lane.reads_of(
                    line
                )
                ));

    // The buffer entry was unpinned, so the write-back completes, and a retry succeeds
    lane.fail_fill[line] = 1'b0;
    model.fill_fails[line] = 1'b0;
    lane.hold_writes = 1'b0;
    wait_probes();
    request = host.request(OP_H_RDSHARED, line, 4);
    wait_host(line);
    expect_true(!request.got_err, "host read after the failure ended in GO_ERR");
  endtask

  // A host request that evicted a filter entry for itself and then parks under the fence
  // gives its kept way up (the checker watches the park), and completes after the flips
  task automatic test_flip_park_reserved();
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    line_t line;
    int unsigned set;
    int unsigned inv_before;
    bank_op op;
    wait_init();
    flip_auto = 1'b1;
    page = test_page(7);
    page_lines(page, lines);
    line = lines[0];
    set  = bank_set_of(line);
    dev_read(op, 0, line);
    wait_op(op);

    // Sixteen host lines of other pages fill the line's filter set
    for (int i = 0; i < SF_WAYS; i++) begin
      void'(host.request(OP_H_RDSHARED, bank_line(set, 900 + 64 * i), 4));
      wait_host(bank_line(set, 900 + 64 * i));
    end

    // The eviction's snoop waits at the port while the flip raises the fence
    inv_before = tb_log::seen("snoop BISnpInv");
    snoop_ready_pct = 0;
    void'(host.request(OP_H_RDSHARED, line, 4));
    wait_snoop_offered("filter eviction");
    fence_delay = 200;
    start_flip(page, 1'b1);
    tick(4);
    snoop_ready_pct = 100;
    wait_host(line);
    wait_flips_done();
    expect_true(tb_log::seen("snoop BISnpInv") == inv_before + 1,
                "expected exactly the one filter eviction");
    expect_true(flips_done == 2, $sformatf(
                "%0d flips, expected the software flip and the one back", flips_done));
  endtask

endclass
