// Host requests parked for a bias flip: what they hold while they wait, refusals, and
// flips that fail at their table read or write

class tb_park_tests extends tb_fair_tests;

  function new(virtual tb_bank_bus_if bus, int unsigned bank_id);
    super.new(bus, bank_id);
  endfunction

  virtual task automatic run_test();
    case (test_name)
      "flip_park_mshr": test_flip_park_mshr();
      "flip_refence_full": test_flip_refence_full();
      "host_park_iso": test_host_park_iso();
      "flip_error_other_dir": test_flip_error_other_dir();
      "flip_write_error": test_flip_write_error();
      "park_pass_slot": test_park_pass_slot();
      default: super.run_test();
    endcase
  endtask

  task automatic wait_bias_faults(int unsigned count, int unsigned limit = 5000);
    longint unsigned start;
    start = cycle;
    while (host_bias_faults < count && cycle - start < limit) tick();
    expect_true(
        host_bias_faults >= count, $sformatf(
        "%0d HOST_BIAS faults after %0d cycles, expected %0d", host_bias_faults, limit, count));
  endtask

  task automatic wait_answer(bank_op op, int unsigned limit);
    longint unsigned start;
    start = cycle;
    while (!op.answered && cycle - start < limit) tick();
  endtask

  // Eight host reads of tenant 4 park on a device-biased page while the flip is held.
  // Device reads of tenant 2 to other lines then keep req busy, and the flip is let go
  // among them, so the woken reads go again with requests waiting behind them. The
  // slot_after_writer assertion in tb_bank checks each of those slots.
  task automatic test_park_pass_slot();
    localparam tenant_t HOST_TENANT = 4;
    localparam tenant_t DEV_TENANT = 2;
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    line_t parked[$];
    bank_op op;
    bank_op reads[$];
    wait_init();
    cycle_limit = 40000;
    page = test_page(19);
    page_lines(page, lines);
    lane.device_pages[page] = 1'b1;
    for (int i = 0; i < lines.size() && i < 8; i++) parked.push_back(lines[i]);

    flip_auto = 1'b1;
    flip_hold = 1'b1;
    foreach (parked[i]) void'(host.request(OP_H_RDSHARED, parked[i], HOST_TENANT));
    wait_bias_faults(parked.size());
    tick(20);

    for (int i = 0; i < 300; i++) begin
      dev_read(op, i % NUM_DEV_PORTS, bank_line(940 + i % 24, 10 + i % 3), DEV_TENANT);
      reads.push_back(op);
      if (i == 40) flip_hold = 1'b0;
    end
    foreach (parked[i]) wait_host(parked[i], 40000);
    foreach (reads[i]) wait_op(reads[i], 40000);
    wait_flips_done(40000);
    expect_true(bus.park_pass_with_req != 0, "no park pass met a waiting request");
    $display("park passes with a request waiting: %0d", bus.park_pass_with_req);
  endtask

  // Design review R2. Two host reads of tenant 4 (MSHR_MAX 2) find from their fills that
  // their page is device-biased and wait for a flip that the testbench holds back. A device
  // read of tenant 4 that misses meanwhile must get an MSHR, and the 40 reads of other
  // tenants to its line must drain behind it. Where parked requests kept their MSHRs, the
  // read waited for good, the queue filled behind it and the woken requests never went.
  task automatic test_flip_park_mshr();
    localparam tenant_t HOST_TENANT = 4;
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    line_t line;
    bank_op own;
    bank_op op;
    bank_op reads[$];
    wait_init();
    cycle_limit = 60000;
    cfg.mshr_max[HOST_TENANT] = MSHR_COUNT_W'(2);
    tick(4);
    flip_auto = 1'b1;
    flip_hold = 1'b1;
    page = test_page(11);
    page_lines(page, lines);
    lane.device_pages[page] = 1'b1;

    void'(host.request(OP_H_RDSHARED, lines[0], HOST_TENANT));
    void'(host.request(OP_H_RDSHARED, lines[1], HOST_TENANT));
    wait_bias_faults(2);

    line = bank_line(910, 6);
    dev_read(own, 0, line, HOST_TENANT);
    for (int i = 0; i < 40; i++) begin
      dev_read(op, i % NUM_DEV_PORTS, line, tenant_t'(i % 4));
      reads.push_back(op);
    end
    wait_answer(own, 3000);
    expect_true(own.answered, "device read of the parked requests' tenant found no MSHR");
    expect_true(host.busy(lines[0]) && host.busy(lines[1]),
                "a host request was answered before its flip");

    flip_hold = 1'b0;
    wait_host(lines[0]);
    wait_host(lines[1]);
    foreach (reads[i]) wait_op(reads[i]);
    wait_flips_done();
    expect_true(lane.reads_of(lines[0]) == 2 && lane.reads_of(lines[1]) == 2,
                "host reads did not miss again after their flip");
  endtask

  // Design review V1. Tenant 4 (MSHR_MIN and MSHR_MAX 15) has fifteen host reads missing
  // on a device-biased page with their fills held, and a host hit on the page asks for
  // flip F1 to host bias. A software flip F2 of the page back to device bias waits behind
  // F1. A device read of tenant 4 to another page and 30 device reads of tenant 1 (MSHR_MIN
  // 32) to the page's lines wait in replay entries. The fills then say device, and the
  // fifteen requests park beside the first. The device read of tenant 4 must be served
  // before F1 ends, because parked requests hold no MSHR. F1 wakes them, F2 raises the
  // fence again at once, and everything must still complete.
  task automatic test_flip_refence_full();
    localparam tenant_t HOST_TENANT = 4;
    localparam tenant_t DEV_TENANT = 1;
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    int unsigned count;
    bank_op op;
    bank_op own;
    bank_op reads[$];
    longint unsigned first_wake;
    wait_init();
    cycle_limit = 80000;
    cfg.mshr_min[HOST_TENANT] = MSHR_COUNT_W'(15);
    cfg.mshr_max[HOST_TENANT] = MSHR_COUNT_W'(15);
    cfg.mshr_min[DEV_TENANT] = MSHR_COUNT_W'(32);
    tick(4);
    page = test_page(12);
    page_lines(page, lines);
    count = lines.size() > 16 ? 16 : lines.size();
    lane.device_pages[page] = 1'b1;
    dev_read(op, 0, lines[0], DEV_TENANT);
    wait_op(op);

    lane.hold_reads = 1'b1;
    for (int i = 1; i < count; i++) void'(host.request(OP_H_RDSHARED, lines[i], HOST_TENANT));
    tick(40);
    flip_auto   = 1'b1;
    fence_delay = 600;
    void'(host.request(OP_H_RDSHARED, lines[0], HOST_TENANT));
    while (!fenced(lines[0])) tick();
    start_flip(page, 1'b1);

    dev_read(own, 0, bank_line(915, 7), HOST_TENANT);
    for (int i = 0; i < 30; i++) begin
      dev_read(op, i % NUM_DEV_PORTS, lines[1+i%(count-1)], DEV_TENANT);
      reads.push_back(op);
    end
    tick(100);
    lane.hold_reads = 1'b0;
    while (flips_done == 0) tick();
    first_wake = wake_cycle;
    expect_true(own.answered && own.answer_cycle < first_wake,
                "device read of the parked requests' tenant was not served before their flip");
    expect_true(host_bias_faults == count, $sformatf(
                "%0d HOST_BIAS faults for %0d host requests", host_bias_faults, count));

    wait_op(own);
    foreach (reads[i]) wait_op(reads[i], 40000);
    for (int i = 0; i < count; i++) wait_host(lines[i], 40000);
    wait_flips_done(40000);
    expect_true(flips_done >= 3, $sformatf(
                "%0d flips, expected F1, F2 and a flip back to host bias", flips_done));
  endtask

  // Design review R4. Tenant 4's flips cannot start (its migration bucket is empty, which
  // the testbench plays by holding every flip), and it sends 30 host reads that hit
  // device-biased lines of two pages. The engine refuses the bank's requests for the
  // second page while the first one waits. The parked reads hold no replay entry, so the
  // bank never raises probe_only and device reads of tenant 2 keep being served.
  task automatic test_host_park_iso();
    localparam tenant_t HOST_TENANT = 4;
    localparam tenant_t DEV_TENANT = 2;
    logic [PAGE_W-1:0] pages[2];
    line_t lines[$];
    line_t parked[$];
    line_t other[$];
    bank_op op;
    bank_op reads[$];
    int unsigned probe_only_cycles;
    longint unsigned start;
    wait_init();
    cycle_limit = 80000;
    for (int p = 0; p < 2; p++) begin
      pages[p] = test_page(13 + p);
      page_lines(pages[p], lines);
      lane.device_pages[pages[p]] = 1'b1;
      for (int i = 0; i < lines.size() && i < 15; i++) parked.push_back(lines[i]);
    end
    foreach (parked[i]) begin
      dev_read(op, i % NUM_DEV_PORTS, parked[i], DEV_TENANT);
      wait_op(op);
    end
    for (int i = 0; i < 16; i++) begin
      other.push_back(bank_line(920 + i, 8));
      dev_read(op, i % NUM_DEV_PORTS, other[i], DEV_TENANT);
      wait_op(op);
    end

    flip_auto = 1'b1;
    flip_hold = 1'b1;
    refuse_other = 1'b1;
    foreach (parked[i]) void'(host.request(OP_H_RDSHARED, parked[i], HOST_TENANT));
    wait_bias_faults(parked.size());
    tick(50);

    // Device reads of another tenant while every host read waits
    probe_only_cycles = 0;
    start = cycle;
    for (int i = 0; i < 200; i++) begin
      dev_read(op, i % NUM_DEV_PORTS, other[i%other.size()], DEV_TENANT);
      reads.push_back(op);
      if (bus.probe_only_now === 1'b1) probe_only_cycles++;
      tick();
    end
    foreach (reads[i]) begin
      while (!reads[i].answered && cycle - start < 4000) begin
        if (bus.probe_only_now === 1'b1) probe_only_cycles++;
        tick();
      end
      expect_true(
          reads[i].answered, $sformatf(
          "device read not served while host reads waited for a held flip: %s", reads[i].describe()
          ));
    end
    expect_true(probe_only_cycles == 0, $sformatf(
                "probe_only high for %0d cycles while %0d host reads waited for a flip",
                probe_only_cycles,
                parked.size()
                ));
    foreach (parked[i]) begin
      expect_true(host.busy(parked[i]), $sformatf(
                  "host read of %08h answered before its flip", parked[i]));
    end
    expect_true(flip_refusals != 0, "no flip request was refused");

    flip_hold = 1'b0;
    foreach (parked[i]) wait_host(parked[i], 40000);
    wait_flips_done(40000);
    refuse_other = 1'b0;
  endtask

  // Design review V7. A host read that asked for a flip to host bias is woken by a
  // software flip of its page to device bias whose table read fails. That wake is not for
  // its direction, so the read goes again and is served after its own flip. A read of
  // another page whose own flip to host bias fails is then answered GO_ERR.
  task automatic test_flip_error_other_dir();
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    bank_op op;
    bank_op request;
    wait_init();
    cycle_limit = 40000;
    page = test_page(15);
    page_lines(page, lines);
    lane.device_pages[page] = 1'b1;
    dev_read(op, 0, lines[0]);
    wait_op(op);

    flip_auto = 1'b1;
    flip_hold = 1'b1;
    start_flip(page, 1'b1, 1'b1);
    request = host.request(OP_H_RDSHARED, lines[0], 4);
    while (flip_requests == 0) tick();
    flip_hold = 1'b0;
    wait_host(lines[0]);
    expect_true(flips_failed == 1, $sformatf("%0d failed flips, expected 1", flips_failed));
    expect_true(request.answered && !request.got_err,
                "a failed flip to device bias answered a host read waiting for host bias");
    expect_true(host.state_of(lines[0]) == HOST_S, "host does not hold the line after its flip");
    wait_flips_done();

    page = test_page(16);
    page_lines(page, lines);
    lane.device_pages[page] = 1'b1;
    read_fails[page] = 1'b1;
    dev_read(op, 1, lines[0]);
    wait_op(op);
    request = host.request(OP_H_RDSHARED, lines[0], 5);
    expect_flip_error(request);
    while (host.busy(lines[0]) && flips_failed < 5) tick();
    expect_true(request.got_err,
                "a failed flip to host bias did not end its host read with GO_ERR");
    read_fails.delete(page);
    wait_flips_done();
  endtask

  // Design review R6. A flip whose table write fails drains the page again the other way
  // before its wake. After a failed flip to host bias the waiting host read is answered
  // GO_ERR, and a later host hit on a line of the page still finds device bias and asks
  // for a flip. After a failed flip to device bias a host hit is served as on a host-biased
  // page, and a device write to a line the host holds snoops it.
  task automatic test_flip_write_error();
    logic [PAGE_W-1:0] page;
    line_t lines[$];
    bank_op op;
    bank_op request;
    int unsigned faults_before;
    int unsigned asked_before;
    int unsigned inv_before;
    wait_init();
    cycle_limit = 60000;
    flip_auto = 1'b1;

    // To host bias, failing
    page = test_page(17);
    page_lines(page, lines);
    lane.device_pages[page] = 1'b1;
    for (int i = 0; i < 3; i++) begin
      dev_read(op, i, lines[i]);
      wait_op(op);
    end
    dev_write(op, 2, lines[2], random_be(), random_data());
    wait_op(op);
    write_fails[page] = 1'b1;
    request = host.request(OP_H_RDSHARED, lines[0], 4);
    expect_flip_error(request);
    while (host.busy(lines[0]) && flips_failed < 4) tick();
    expect_true(request.got_err, "host read whose flip's table write failed got no GO_ERR");
    expect_true(flips_failed == 1, $sformatf("%0d failed flips, expected 1", flips_failed));
    write_fails.delete(page);
    wait_flips_done();
    expect_true(lane.device_pages.exists(page), "a failed flip changed the bias");

    // Device hits go on as before, and a host hit finds the table's device bias
    dev_write(op, 1, lines[2], random_be(), random_data());
    wait_op(op);
    dev_read(op, 0, lines[1]);
    wait_op(op);
    faults_before = host_bias_faults;
    asked_before  = flip_requests;
    void'(host.request(OP_H_RDSHARED, lines[1], 4));
    wait_host(lines[1]);
    wait_flips_done();
    expect_true(host_bias_faults == faults_before + 1,
                "host hit after a failed flip to host bias did not find device bias");
    expect_true(flip_requests > asked_before, "host hit on a device-biased line asked for no flip");
    expect_true(!lane.device_pages.exists(page), "page did not become host-biased");

    // To device bias, failing
    page = test_page(18);
    page_lines(page, lines);
    void'(host.request(OP_H_RDSHARED, lines[0], 4));
    wait_host(lines[0]);
    dev_read(op, 1, lines[1]);
    wait_op(op);
    void'(host.request(OP_H_RDOWN, lines[2], 5));
    wait_host(lines[2]);
    host.modify(lines[2]);
    write_fails[page] = 1'b1;
    start_flip(page, 1'b1);
    wait_flips_done();
    write_fails.delete(page);
    expect_true(flips_failed == 2, $sformatf("%0d failed flips, expected 2", flips_failed));
    expect_true(!lane.device_pages.exists(page), "a failed flip changed the bias");
    expect_true(host.state_of(lines[0]) == HOST_I && host.state_of(lines[2]) == HOST_I,
                "host copies survived the drain of a flip to device bias");
    wait_write_back(lines[2], 1);
    expect_true(lane.writes_of(lines[2]) == 1, "dirty host data was not written back by the drain");

    faults_before = host_bias_faults;
    asked_before  = flip_requests;
    void'(host.request(OP_H_RDSHARED, lines[1], 5));
    wait_host(lines[1]);
    expect_true(host_bias_faults == faults_before && flip_requests == asked_before,
                "host hit after a failed flip to device bias did not find host bias");
    expect_true(host.state_of(lines[1]) == HOST_S, "host hit after a failed flip was not granted");
    inv_before = host.inv_seen.exists(lines[1]) ? host.inv_seen[lines[1]] : 0;
    dev_write(op, 2, lines[1], random_be(), random_data());
    wait_op(op);
    expect_true(host.inv_seen.exists(lines[1]) && host.inv_seen[lines[1]] == inv_before + 1,
                "device write to a line the host holds sent no BISnpInv");
  endtask

endclass
