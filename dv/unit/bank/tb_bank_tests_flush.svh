// Requests that wait for a bias flip, against range flushes and a failing flip; this class is
// the one the top runs

class tb_tests extends tb_hold_tests;

  function new(virtual tb_bank_bus_if bus, int unsigned bank_id);
    super.new(bus, bank_id);
  endfunction

  virtual task automatic run_test();
    case (test_name)
      "flip_flush_fence": test_flip_flush_fence();
      "flip_flush_hit": test_flip_flush_hit();
      "flush_no_mshr": test_flush_no_mshr();
      "flip_error_host": test_flip_error_host();
      default: super.run_test();
    endcase
  endtask

  // Control's probe engine runs a flush and a flip drain one at a time, so a flush that
  // started first holds the drain back until its last probe retires. The testbench keeps the
  // flip in its fence step until then and sends no flip probe. A flush probe that waits for
  // the parked request would wait for the wake for good, and the cycle watchdog ends the test.
  task automatic flush_before_drain(line_t line);
    bank_op flush;
    int unsigned writes_before;
    writes_before = lane.writes_of(line);
    flush = try_probe(OP_PRB_FLUSH_LINE, line);
    wait_accepted(flush);
    while (probe_done_seen != probes_accepted) tick();
    expect_true(flip_state == FLIP_FENCE, "the flip left its fence step before the flush ended");
    expect_true(host.busy(line), $sformatf("host request to %08h answered under the fence", line));
    wait_write_back(line, writes_before + 1);
    expect_true(lane.writes_of(line) == writes_before + 1, $sformatf(
                "flush of dirty line %08h wrote back nothing", line));

    // Drain now
    flip_wait = 0;
  endtask

  // Counterexample D1 of the flip model: a host request parks under the fence of a software
  // flip, and a flush probe of its line arrives before the flip's drain
  task automatic test_flip_flush_fence();
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    bank_op op;
    data_t data;
    wait_init();
    cycle_limit = 40000;
    page = test_page(8);
    page_lines(page, lines);
    lane.device_pages[page] = 1'b1;

    data = random_data();
    dev_write(op, 0, lines[0], FULL_BE, data);
    wait_op(op);

    fence_delay = 1_000_000;
    start_flip(page, 1'b0);
    while (!fenced(lines[0])) tick();
    tick(2);
    void'(host.request(OP_H_RDSHARED, lines[0], 4));
    tick(60);
    flush_before_drain(lines[0]);

    wait_host(lines[0]);
    wait_flips_done();
    expect_true(!lane.device_pages.exists(page), "page did not become host-biased");
    expect_true(host.state_of(lines[0]) == HOST_S, "host does not hold the line after the flip");
    expect_true(host_bias_faults == 0, "HOST_BIAS for a request that found its page host-biased");
  endtask

  // The same loop without a fence of its own: a host request hits a line known to be
  // device-biased, asks for a flip and parks, and a flush probe of the line comes first
  task automatic test_flip_flush_hit();
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    bank_op op;
    wait_init();
    cycle_limit = 40000;
    flip_auto = 1'b1;
    page = test_page(9);
    page_lines(page, lines);
    lane.device_pages[page] = 1'b1;

    dev_read(op, 0, lines[1]);
    wait_op(op);
    dev_write(op, 1, lines[1], random_be(), random_data());
    wait_op(op);

    fence_delay = 1_000_000;
    void'(host.request(OP_H_RDSHARED, lines[1], 5));
    while (!fenced(lines[1])) tick();
    tick(20);
    expect_true(host_bias_faults == 1, $sformatf(
                "%0d HOST_BIAS faults, expected 1", host_bias_faults));
    flush_before_drain(lines[1]);

    wait_host(lines[1]);
    wait_flips_done();
    expect_true(!lane.device_pages.exists(page), "page did not go back to host bias");
    expect_true(host.state_of(lines[1]) == HOST_S, "host does not hold the line after the flip");
  endtask

  // A tenant with MSHR_MAX 0 never gets its miss going, and a read of another tenant to the
  // same line waits behind it. A flush probe of the line passes both.
  task automatic test_flush_no_mshr();
    localparam tenant_t STARVED = 3;
    line_t  line;
    bank_op starved;
    bank_op behind;
    bank_op other;
    bank_op flush;
    wait_init();
    cycle_limit = 40000;
    line = bank_line(900, 3);
    cfg.mshr_max[STARVED] = '0;
    tick(4);

    dev_read(starved, 0, line, STARVED);
    tick(20);
    dev_read(behind, 1, line, 0);
    tick(100);
    expect_true(!starved.answered && !behind.answered,
                "a read was answered while its line waited for a tenant with MSHR_MAX 0");

    flush = try_probe(OP_PRB_FLUSH_LINE, line);
    wait_accepted(flush);
    while (probe_done_seen != probes_accepted) tick();
    expect_true(!starved.answered && !behind.answered,
                "a read was answered while its line waited for a tenant with MSHR_MAX 0");

    // Raise the limit again, and free an MSHR to wake the waiting read
    cfg.mshr_max[STARVED] = MSHR_COUNT_W'(MSHRS);
    tick(4);
    dev_read(other, 2, bank_line(901, 3), 0);
    wait_op(other);
    wait_op(starved);
    wait_op(behind);
  endtask

  // The table read of a flip that a host request asked for fails, so the flip ends without a
  // drain and the page stays device-biased. The request is answered with GO_ERR and does not
  // ask again: a host hit on a device-biased line, a host miss whose fill said device, and a
  // partial WrLine miss, whose bytes must not be written.
  task automatic test_flip_error_host();
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    bank_op op;
    bank_op request;
    int unsigned asked_before;
    int unsigned failed_before;
    wait_init();
    cycle_limit = 40000;
    flip_auto = 1'b1;
    page = test_page(10);
    page_lines(page, lines);
    lane.device_pages[page] = 1'b1;
    read_fails[page] = 1'b1;

    dev_read(op, 0, lines[0]);
    wait_op(op);
    for (int i = 0; i < 2; i++) begin
      asked_before = flip_requests;
      failed_before = flips_failed;
      request = host.request(OP_H_RDSHARED, lines[i], 4);
      expect_flip_error(request);

      // Every flip of the page fails; give up after four of them
      while (host.busy(lines[i]) && flips_failed - failed_before < 4) tick();
      expect_true(!host.busy(lines[i]), $sformatf(
                  "host request still waiting after %0d failed flips of its page",
                  flips_failed - failed_before
                  ));
      expect_true(request.got_err, "host request whose flip failed was not answered with GO_ERR");
      expect_true(
          flip_requests - asked_before == 1, $sformatf(
          "%0d flip requests for one host request whose flip failed", flip_requests - asked_before
          ));
      wait_flips_done();
    end

    // A partial WrLine miss: the model expects it to fail before the bank takes it, so
    // that its bytes never become a version of the line
    model.fill_fails[lines[2]] = 1'b1;
    asked_before = flip_requests;
    failed_before = flips_failed;
    request = host.request(OP_H_WRLINE, lines[2], 5, be_t'(64'h0000_0000_ffff_0000), random_data());
    while (host.busy(lines[2]) && flips_failed - failed_before < 4) tick();
    model.fill_fails.delete(lines[2]);
    expect_true(request.got_err, "WrLine whose flip failed was not answered with GO_ERR");
    expect_true(flip_requests - asked_before == 1, $sformatf(
                "%0d flip requests for one WrLine whose flip failed", flip_requests - asked_before
                ));
    expect_true(lane.writes_of(lines[2]) == 0, "bytes of a WrLine whose flip failed were written");
    wait_flips_done();

    expect_true(lane.device_pages.exists(page), "a failed flip changed the bias");
    expect_true(lane.reads_of(lines[1]) == 1, "host miss whose flip failed read memory again");
    read_fails.delete(page);
  endtask

endclass
