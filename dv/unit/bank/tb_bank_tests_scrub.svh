// Failed write-backs: the scrub of the line, and the value that host and device read afterwards

class tb_scrub_tests extends tb_park_tests;

  function new(virtual tb_bank_bus_if bus, int unsigned bank_id);
    super.new(bus, bank_id);
  endfunction

  virtual task automatic run_test();
    case (test_name)
      "wb_err_host_rdown": test_wb_err_host_rdown();
      "wb_err_scrub_cross": test_wb_err_scrub_cross();
      "wb_err_merged_write": test_wb_err_merged_write();
      "wb_err_burst": test_wb_err_burst();
      "wb_err_full_scrub": test_full_buffer_fills(1'b1);
      "wbb_full_pinned": test_full_buffer_fills(1'b0);
      "wb_err_miss_waits": test_wb_err_miss_waits();
      "wbb_kept_starve": test_kept_starve(1'b0);
      "wbb_kept_starve_read": test_kept_starve(1'b1);
      default: super.run_test();
    endcase
  endtask

  // The testbench does not see a write-back in the buffer, so a test that expects one waits
  // for its B
  task automatic wait_writes_done(line_t line, int unsigned count, int unsigned limit = 2000);
    longint unsigned start;
    start = cycle;
    while (lane.writes_done_of(line) < count && cycle - start < limit) tick();
  endtask

  task automatic wait_wb_errors(int unsigned count, string what, int unsigned limit = 20000);
    longint unsigned start;
    start = cycle;
    while (tb_log::seen("fault FLT_WB_ERR") < count && cycle - start < limit) tick();
    if (tb_log::seen("fault FLT_WB_ERR") < count) begin
      tb_log::error($sformatf(
                    "%s: %0d WB_ERR faults after %0d cycles, %0d expected",
                    what,
                    tb_log::seen(
                        "fault FLT_WB_ERR"
                    ),
                    limit,
                    count
                    ));
    end
  endtask

  // A dirty line of known bias, so that host requests use the bank copy
  task automatic dirty_known(line_t line, int unsigned port);
    bank_op op;
    dev_read(op, port, line);
    wait_op(op);
    dev_write(op, port, line, random_be(), random_data());
    wait_op(op);
  endtask

  // Once the WB_ERR of a line is out and the line is quiet, the host holds no copy other than
  // the line as the model has it, and a device read and a host RdShared return the same data,
  // which is what memory holds. The model takes memory's value for the line if the host
  // wrote nothing since, because the failed write-back lost the rest.
  task automatic check_one_value(line_t line, bit host_wrote, string what);
    bank_op device;
    bank_op shared;
    if (!host_wrote) model.set_value(line, lane.read_mem(line));
    if (host.state_of(line) != HOST_I) begin
      if (host.copy_data[line] != model.get(line)) begin
        tb_log::error($sformatf(
                      "%s: after WB_ERR the host holds line %08h %s with data other than memory's%s:%s",
                      what,
                      line,
                      host.state_of(
                          line
                      ).name(),
                      model.whose(
                          host.copy_data[line]
                      ),
                      data_diff(
                          host.copy_data[line], lane.read_mem(line)
                      )
                      ));
      end
      return;
    end
    if (lane.read_mem(line) != model.get(line)) begin
      tb_log::error($sformatf(
                    "%s: memory does not hold the newest data of line %08h%s",
                    what,
                    line,
                    model.whose(
                        lane.read_mem(line)
                    )
                    ));
    end
    dev_read(device, 3, line);
    wait_op(device);
    shared = host.request(OP_H_RDSHARED, line, 4);
    wait_host(line);
    if (device.answered && shared.answered && device.got_data != shared.got_data) begin
      tb_log::error($sformatf(
                    "%s: device read and host RdShared of line %08h return different data:%s",
                    what,
                    line,
                    data_diff(
                        device.got_data, shared.got_data
                    )
                    ));
    end
  endtask

  // A device write makes the line dirty, a host RdOwn takes it with GO_E and its write-back
  // fails. In the first round the host keeps its copy clean. In the second the B is held
  // while the host writes its copy, so the scrub's BISnpInv brings newer data, which is
  // written back through the same entry.
  task automatic test_wb_err_host_rdown();
    line_t line;
    int unsigned writes_before;
    wait_init();
    for (int round = 0; round < 4; round++) begin
      line = bank_line(560 + round, 1);
      dirty_known(line, round % NUM_DEV_PORTS);
      writes_before = lane.writes_of(line);
      lane.fail_writes[line] = 1;
      if (round % 2 == 1) lane.hold_writes = 1'b1;
      void'(host.request(OP_H_RDOWN, line, 4));
      wait_host(line);
      if (host.state_of(line) != HOST_E) begin
        tb_log::error($sformatf(
                      "RdOwn of dirty line %08h left the host in %s",
                      line,
                      host.state_of(
                          line
                      ).name()
                      ));
      end
      if (round % 2 == 1) begin
        wait_write_back(line, writes_before + 1);
        host.modify(line);
        tick(20);
        lane.hold_writes = 1'b0;
      end
      wait_wb_errors(round + 1, "RdOwn write-back");
      if (round % 2 == 1) wait_writes_done(line, writes_before + 2);
      wait_idle("scrub");
      expect_true(host.state_of(line) == HOST_I, $sformatf(
                  "round %0d: the host still holds line %08h after its WB_ERR", round, line));
      if (round % 2 == 1) begin
        expect_true(lane.writes_of(line) == writes_before + 2, $sformatf(
                    "round %0d: the host's newer data of line %08h was not written back", round,
                    line));
      end
      check_one_value(line, round % 2 == 1, $sformatf("round %0d", round));
    end
  endtask

  // A device read of a line the host holds after RdOwn holds the snoop tracker while the
  // write-back of the line fails. The read may return the lost data, since it reached the
  // bank before the WB_ERR. Once the WB_ERR is out, host and device agree with memory.
  task automatic test_wb_err_scrub_cross();
    line_t line;
    bank_op read;
    wait_init();
    for (int round = 0; round < 4; round++) begin
      line = bank_line(580 + round, 1);
      dirty_known(line, 0);
      lane.fail_writes[line] = 1;
      lane.hold_writes = 1'b1;
      void'(host.request(OP_H_RDOWN, line, 4));
      wait_host(line);
      snoop_ready_pct = 0;
      dev_read(read, 1, line);
      wait_snoop_offered("device read of a host-owned line");
      lane.hold_writes = 1'b0;
      tick(40 + round * 30);
      if (round % 2 == 0) begin
        expect_true(tb_log::seen("fault FLT_WB_ERR") == round, $sformatf(
                    "round %0d: WB_ERR of line %08h before the device read's snoop was answered",
                    round, line));
      end
      snoop_ready_pct = 100;
      wait_op(read);
      wait_wb_errors(round + 1, "write-back crossing a snoop");
      wait_idle("scrub after the snoop");
      check_one_value(line, 1'b0, $sformatf("round %0d", round));
    end
  endtask

  // Two device writes go into one write-back. A one-way tenant's eviction leaves the first in
  // the buffer unsent, a partial write of another tenant fills from that entry, and a host
  // RdOwn of the line, whose bias is then unknown, moves the merged line back into the same
  // entry. The write-back fails, so both writes are lost, and the host's copy with them.
  task automatic test_wb_err_merged_write();
    line_t line;
    bank_op op;
    wait_init();
    cfg.way_mask[5] = 16'h0001;
    cfg.way_mask[6] = 16'h0002;
    line = bank_line(590, 1);
    for (int i = 0; i < 8; i++) begin
      dev_write(op, i % NUM_DEV_PORTS, bank_line(595, 1 + i), FULL_BE, random_data());
      wait_op(op);
    end
    wait_idle("setup");

    // The flushed lines fill the lane queue, so the line's own entry stays unsent
    lane.block_writes = 1'b1;
    for (int i = 0; i < 8; i++) void'(try_probe(OP_PRB_FLUSH_LINE, bank_line(595, 1 + i)));
    tick(100);
    dev_write(op, 0, line, FULL_BE, random_data(), 5);
    wait_op(op);
    dev_write(op, 1, bank_line(590, 2), FULL_BE, random_data(), 5);
    wait_op(op);
    dev_write(op, 2, line, random_be(), random_data(), 6);
    wait_op(op);
    void'(host.request(OP_H_RDOWN, line, 4));
    tick(100);
    expect_true(lane.writes_of(line) == 0,
                "the merged line was written back while the lane refuses writes");
    lane.fail_writes[line] = 1;
    lane.block_writes = 1'b0;
    wait_host(line);
    wait_probes();
    wait_wb_errors(1, "merged write-back");
    wait_idle("scrub of the merged line");
    expect_true(lane.writes_of(line) == 1, $sformatf(
                "line %08h was written back %0d times, once expected", line, lane.writes_of(line)));
    expect_true(lane.read_mem(line) == initial_data(line),
                "memory holds data of a failed write-back");
    check_one_value(line, 1'b0, "merged write");
  endtask

  // Failed write-backs of a dozen host-listed lines at once, more than the eviction trackers
  // and snoops the scrubs can use at a time. Every third line the host holds after RdOwn and
  // keeps clean, every third it writes, and every third it holds shared beside a dirty bank
  // copy that a flush writes back.
  task automatic test_wb_err_burst();
    localparam int unsigned LINES = 12;
    line_t lines[LINES];
    int unsigned writes_before[LINES];
    wait_init();
    wb_err_in_order = 1'b0;
    host.snoop_delay_max = 40;
    lane.hold_writes = 1'b1;
    for (int i = 0; i < LINES; i++) begin
      lines[i] = bank_line(600 + i, 1);
      dirty_known(lines[i], i % NUM_DEV_PORTS);
      writes_before[i] = lane.writes_of(lines[i]);
      lane.fail_writes[lines[i]] = 1;
      void'(host.request(i % 3 == 2 ? OP_H_RDSHARED : OP_H_RDOWN, lines[i], tenant_t'(4 + i % 2)));
      wait_host(lines[i]);
      if (i % 3 == 1) host.modify(lines[i]);
      if (i % 3 == 2) void'(try_probe(OP_PRB_FLUSH_LINE, lines[i]));
    end
    for (int i = 0; i < LINES; i++) wait_write_back(lines[i], writes_before[i] + 1);
    lane.hold_writes = 1'b0;
    wait_probes();
    wait_wb_errors(LINES, "burst");
    for (int i = 1; i < LINES; i += 3) wait_writes_done(lines[i], writes_before[i] + 2);
    wait_idle("burst scrubs");
    for (int i = 0; i < LINES; i++) begin
      expect_true(host.state_of(lines[i]) == HOST_I, $sformatf(
                  "the host still holds line %08h after its WB_ERR", lines[i]));
      expect_true(lane.writes_of(lines[i]) == writes_before[i] + (i % 3 == 1 ? 2 : 1),
                  $sformatf("line %08h written back %0d times", lines[i],
                            lane.writes_of(lines[i]) - writes_before[i]));
    end
    host.snoop_delay_max = 6;
    for (int i = 0; i < LINES; i++) begin
      check_one_value(lines[i], i % 3 == 1, $sformatf("burst line %0d", i));
    end
  endtask

  // Every buffer entry holds the write-back of a line that a miss then fills from that entry,
  // and every fill has a dirty victim, because tenant 5 has one way. With failing writes each
  // line also waits for its scrub. Without, the B return while the fills still pin their
  // entries, and every odd line is a partial write. The watchdog ends a hang.
  task automatic test_full_buffer_fills(bit failing);
    localparam int unsigned LINES = WBB_ENTRIES;
    line_t lines[LINES];
    line_t victims[LINES];
    bank_op misses[LINES];
    bank_op op;
    int unsigned answered;
    wait_init();
    cycle_limit = 60000;
    wb_err_in_order = 1'b0;
    cfg.way_mask[5] = 16'h0001;
    for (int i = 0; i < LINES; i++) begin
      lines[i] = bank_line(300 + i, 1);
      victims[i] = bank_line(300 + i, 2);
      dev_write(op, i % NUM_DEV_PORTS, lines[i], FULL_BE, random_data(), 5);
    end
    wait_idle("dirty lines");

    // Each line leaves for the buffer, and its B is held
    lane.hold_writes = 1'b1;
    for (int i = 0; i < LINES; i++) begin
      if (failing) lane.fail_writes[lines[i]] = 1;
      dev_write(op, i % NUM_DEV_PORTS, victims[i], FULL_BE, random_data(), 5);
    end
    tick(300);

    // Misses filled from the buffer, each evicting its dirty victim
    for (int i = 0; i < LINES; i++) begin
      if (!failing && i % 2 == 1) begin
        dev_write(misses[i], i % NUM_DEV_PORTS, lines[i], random_be(), random_data(), 5);
      end else begin
        dev_read(misses[i], i % NUM_DEV_PORTS, lines[i], 5);
      end
    end
    tick(300);
    lane.hold_writes = 1'b0;

    answered = 0;
    while (answered < LINES) begin
      tick();
      answered = 0;
      foreach (misses[i]) if (misses[i].answered) answered++;
    end
    if (failing) wait_wb_errors(LINES, "full buffer of failed write-backs");
    wait_idle("fills and scrubs");
    expect_true(lane.total_err_writes == (failing ? LINES : 0), $sformatf(
                "%0d write-backs failed, %0d expected", lane.total_err_writes,
                failing ? LINES : 0));

    // Read back every line, a failed one after its WB_ERR from memory
    for (int i = 0; i < LINES; i++) begin
      if (failing) begin
        check_one_value(lines[i], 1'b0, $sformatf("line %0d", i));
      end else begin
        dev_read(op, i % NUM_DEV_PORTS, lines[i]);
        wait_op(op);
      end
      dev_read(op, i % NUM_DEV_PORTS, victims[i]);
      wait_op(op);
    end
    wait_idle("read-back");
  endtask

  // Four scrubs of host-owned lines hold the eviction trackers while their snoops are held.
  // Four more lines the host holds shared fail their write-backs too, and their scrubs wait
  // for a tracker. Device reads of those lines miss in the bank after the failure, so they
  // must wait for the scrubs and return what memory holds, not the lost data.
  task automatic test_wb_err_miss_waits();
    localparam int unsigned LINES = 4;
    line_t owned[LINES];
    line_t shared[LINES];
    bank_op reads[LINES];
    int unsigned answered;
    wait_init();
    wb_err_in_order = 1'b0;
    for (int i = 0; i < LINES; i++) begin
      owned[i]  = bank_line(640 + i, 1);
      shared[i] = bank_line(650 + i, 1);
      dirty_known(owned[i], i);
      dirty_known(shared[i], i);
      void'(host.request(OP_H_RDSHARED, shared[i], 4));
      wait_host(shared[i]);
    end

    // The scrubs of the owned lines take every eviction tracker
    snoop_ready_pct = 0;
    foreach (owned[i]) begin
      lane.fail_writes[owned[i]] = 1;
      void'(host.request(OP_H_RDOWN, owned[i], 4));
      wait_host(owned[i]);
    end
    wait_snoop_offered("scrub of an owned line");
    tick(100);

    // The shared lines leave the bank, and their write-backs fail
    foreach (shared[i]) begin
      lane.fail_writes[shared[i]] = 1;
      void'(try_probe(OP_PRB_FLUSH_LINE, shared[i]));
    end
    foreach (shared[i]) wait_writes_done(shared[i], 1);
    tick(50);
    expect_true(tb_log::seen("fault FLT_WB_ERR") == 0,
                "WB_ERR raised while every scrub waits for a snoop or a tracker");

    foreach (shared[i]) begin
      model.set_value(shared[i], lane.read_mem(shared[i]));
      dev_read(reads[i], i, shared[i]);
    end
    tick(300);
    answered = 0;
    foreach (reads[i]) if (reads[i].answered) answered++;
    expect_true(answered == 0, $sformatf(
                "%0d device reads of lines with failed write-backs answered before their scrubs",
                answered));

    snoop_ready_pct = 100;
    foreach (reads[i]) wait_op(reads[i]);
    wait_probes();
    wait_wb_errors(2 * LINES, "scrubs behind held snoops");
    wait_idle("scrubs");
    for (int i = 0; i < LINES; i++) begin
      check_one_value(owned[i], 1'b0, $sformatf("owned line %0d", i));
      check_one_value(shared[i], 1'b0, $sformatf("shared line %0d", i));
    end
  endtask

  // Tenant 5 has one way, and 31 streams each alternate partial writes between two dirty
  // lines of their set, so every fill pins its own line's entry before the B is in. While
  // they run, a host DirtyEvict, a flush of a dirty line and a flip to device bias of a page
  // with a host-E line each need a new buffer entry. Each must finish within two write-back
  // latencies plus 250 cycles, the flip counted from its probes to the end of its drain.
  // With read_first each stream reads its line before the write, so the miss that pins the
  // entry is a read and the write hits.
  bit streams_running;
  int unsigned stream_writes;

  task automatic timed_claim(string what, longint unsigned start, bit finished);
    int unsigned bound;
    string outcome;
    bound = 2 * lane.lat_max + 250;
    outcome = "finished";
    if (!finished) outcome = "still waiting";
    tb_log::info($sformatf("%s took %0d cycles with %0d stream writes", what, cycle - start,
                           stream_writes));
    expect_true(finished && cycle - start <= bound, $sformatf(
                "%s %s after %0d cycles of stream traffic, bound %0d", what, outcome,
                cycle - start, bound));
  endtask

  task automatic test_kept_starve(bit read_first);
    localparam int unsigned SETS = 32;
    line_t first[SETS];
    line_t second[SETS];
    line_t evict_line;
    line_t flush_line;
    line_t flip_line;
    bank_op op;
    bank_op flush;
    longint unsigned start;
    int unsigned streams;
    int unsigned latency;
    int unsigned done_before;
    wait_init();
    streams = arg("STREAMS", 31);
    latency = arg("WLAT", 400);
    cycle_limit = 200000;
    wb_err_in_order = 1'b0;
    lane.lat_min = latency;
    lane.lat_max = latency;
    cfg.way_mask[5] = 16'h0001;

    // Lines for the three claims, outside the streams' pages
    evict_line = bank_line(900, 1);
    flip_line  = bank_line(920, 1);
    flush_line = bank_line(940, 1);
    void'(host.request(OP_H_RDOWN, evict_line, 4));
    wait_host(evict_line);
    host.modify(evict_line);
    void'(host.request(OP_H_RDOWN, flip_line, 4));
    wait_host(flip_line);
    host.modify(flip_line);
    dev_write(op, 0, flush_line, FULL_BE, random_data(), 4);
    wait_op(op);

    // Two dirty lines of tenant 5 per set
    for (int s = 0; s < SETS; s++) begin
      first[s]  = bank_line(400 + s, 1);
      second[s] = bank_line(400 + s, 2);
      dev_write(op, s % NUM_DEV_PORTS, first[s], FULL_BE, random_data(), 5);
      wait_op(op);
      dev_write(op, s % NUM_DEV_PORTS, second[s], FULL_BE, random_data(), 5);
      wait_op(op);
    end

    // Closed-loop streams
    streams_running = 1'b1;
    stream_writes = 0;
    for (int s = 0; s < streams; s++) begin
      fork
        automatic int unsigned k = s;
        begin
          bank_op mine;
          int unsigned n;
          n = 0;
          while (streams_running) begin
            if (read_first) begin
              dev_read(mine, k % NUM_DEV_PORTS, (n % 2 == 0) ? first[k] : second[k], 5);
              wait_op(mine, 50000);
            end
            dev_write(mine, k % NUM_DEV_PORTS, (n % 2 == 0) ? first[k] : second[k],
                      random_be(), random_data(), 5);
            wait_op(mine, 50000);
            n++;
            stream_writes++;
          end
        end
      join_none
    end
    tick(3000);

    // Host DirtyEvict of a line it holds E
    start = cycle;
    void'(host.request(OP_H_DIRTYEVICT, evict_line, 4));
    while (host.busy(evict_line) && cycle - start < 30000) tick();
    timed_claim("host DirtyEvict", start, !host.busy(evict_line));

    // Flush of a dirty line
    start = cycle;
    done_before = probe_done_seen;
    flush = try_probe(OP_PRB_FLUSH_LINE, flush_line);
    while (probe_done_seen == done_before && cycle - start < 30000) tick();
    timed_claim("flush probe", start, probe_done_seen != done_before);

    // Flip to device bias of a page with a host-E line
    start_flip(page_of(flip_line), 1'b1);
    while (flip_state != FLIP_DRAIN) tick();
    start = cycle;
    while (flip_state == FLIP_DRAIN && cycle - start < 30000) tick();
    timed_claim("flip drain", start, flip_state != FLIP_DRAIN);
    while (flip_busy()) tick();

    streams_running = 1'b0;
    wait_host(evict_line, 20000);
    wait_probes();
    wait_idle("streams");
  endtask
endclass
