// Write-back buffer tests: queries from the migration engine, error reports, replay room

class tb_buffer_tests extends tb_host_tests;

  function new(virtual tb_bank_bus_if bus, int unsigned bank_id);
    super.new(bus, bank_id);
  endfunction

  virtual task automatic run_test();
    case (test_name)
      "wbb_query": test_wbb_query();
      "wb_error_order": test_wb_error_order();
      "replay_reserve": test_replay_reserve();
      "wbb_issue_order": test_wbb_issue_order();
      default: super.run_test();
    endcase
  endtask

  task automatic wait_accept_all(string what, int unsigned limit = 2000);
    longint unsigned start;
    start = cycle;
    while (presented != null || issue_q.size() != 0) begin
      if (cycle - start > limit) begin
        tb_log::error($sformatf("%s: requests not accepted within %0d cycles", what, limit));
        return;
      end
      tick();
    end
  endtask

  // Flushed lines are in the buffer, the rest are not
  task automatic query_all(line_t flushed[$], line_t others[$], bit flushed_busy, string why);
    foreach (flushed[i]) query_buffer(flushed[i], flushed_busy, why);
    foreach (others[i]) query_buffer(others[i], 0, "not flushed");
    wait_queries();
  endtask

  // Tenant 5 has one way, so every full-line write to a new tag of a set evicts the dirty
  // line written there before. The lane refuses writes for the first 400 cycles, so the
  // buffer fills, and then takes every write with a B after 2 to 4 cycles while the stream
  // goes on. Entries are then freed and claimed again while older ones still wait, and the
  // wb_round_robin check in tb_bank sees the order in which they leave.
  task automatic test_wbb_issue_order();
    bank_op op;
    wait_init();
    cycle_limit = 60000;
    cfg.way_mask[5] = 16'h0001;
    tick(4);
    for (int i = 0; i < 48; i++) begin
      dev_write(op, i % NUM_DEV_PORTS, bank_line(600 + i, 1), FULL_BE, random_data(), 5);
    end
    wait_idle("fill phase");

    lane.lat_min = 2;
    lane.lat_max = 4;
    lane.block_writes = 1'b1;
    fork
      begin
        tick(400);
        lane.block_writes = 1'b0;
      end
    join_none
    for (int tag = 2; tag < 12; tag++) begin
      for (int i = 0; i < 48; i++) begin
        dev_write(op, i % NUM_DEV_PORTS, bank_line(600 + i, tag), FULL_BE, random_data(), 5);
      end
    end
    wait_idle("drain");
    tb_log::info($sformatf("%0d write-backs waited behind eight or more others",
                           bus.wb_long_waits));
    if (bus.wb_long_waits == 0) tb_log::error("no write-back waited behind a full buffer");
  endtask

  // The buffer holds a flushed line while the lane refuses its write, while the write waits
  // for its B, and while a failed write waits for its report, and then lets it go
  task automatic test_wbb_query();
    line_t flushed[$];
    line_t others[$];
    line_t line;
    bank_op op;
    longint unsigned start;
    int unsigned done_before;
    wait_init();
    for (int i = 0; i < 8; i++) begin
      line = bank_line(620 + i, 3);
      flushed.push_back(line);
      dev_write(op, i % NUM_DEV_PORTS, line, FULL_BE, random_data());
    end
    for (int i = 0; i < 4; i++) begin
      line = bank_line(620 + i, 4);
      others.push_back(line);
      dev_write(op, i % NUM_DEV_PORTS, line, i % 2 == 0 ? FULL_BE : random_be(), random_data());
    end
    for (int i = 0; i < 2; i++) begin
      line = bank_line(640 + i, 3);
      others.push_back(line);
      dev_read(op, i, line);
    end
    others.push_back(bank_line(641, 5));
    wait_idle("setup");
    query_all(flushed, others, 1'b0, "nothing flushed yet");

    // Lane refuses writes: some wait in the lane queue, the rest in the buffer
    lane.block_writes = 1'b1;
    foreach (flushed[i]) void'(try_probe(OP_PRB_FLUSH_LINE, flushed[i]));
    wait_accept_all("flushes");
    tick(100);
    if (lane.writes_out != 0) tb_log::error("write-back accepted while the lane refuses writes");
    query_all(flushed, others, 1'b1, "flushed, the lane refuses its write");

    // Writes at the lane, their B held
    lane.hold_writes = 1'b1;
    lane.block_writes = 1'b0;
    start = cycle;
    while (lane.writes_out != flushed.size() && cycle - start < 1000) tick();
    if (lane.writes_out != flushed.size()) begin
      tb_log::error($sformatf("%0d of %0d write-backs at the lane", lane.writes_out, flushed.size()
                    ));
    end
    query_all(flushed, others, 1'b1, "its write waits for the B");

    // Every cycle a query of the first line while the B come back, one of them failing.
    // Once its B has been driven, a good write-back leaves the buffer by the next cycle.
    lane.fail_writes[flushed[1]] = 1;
    lane.hold_writes = 1'b0;
    done_before = lane.writes_done_of(flushed[0]);
    start = cycle;
    while (probe_done_seen != probes_accepted && cycle - start < 2000) begin
      if (lane.writes_done_of(flushed[0]) != done_before) begin
        query_buffer(flushed[0], 0, "its B was driven in an earlier cycle");
      end else begin
        query_buffer(flushed[0], -1);
      end
      tick();
    end
    wait_queries();
    wait_probes();
    wait_idle("write-backs");
    if (tb_log::seen("fault FLT_WB_ERR") != 1) tb_log::error("failed write-back not reported");
    model.set_value(flushed[1], lane.read_mem(flushed[1]));
    query_all(flushed, others, 1'b0, "write-back finished");
  endtask

  // Failed write-backs whose reports wait together behind a stream of pipeline faults go out
  // round-robin by buffer entry, starting after the entry reported last. Each round first
  // reports one failure alone, so the next round starts from a known entry.
  task automatic test_wb_error_order();
    line_t lines[$];
    line_t line;
    bank_op op;
    longint unsigned start;
    int unsigned expected_reports;
    wait_init();
    stray_goack_line = bank_line(700, 7);
    expected_reports = 0;
    for (int round = 0; round < 6; round++) begin
      // One failure alone
      line = bank_line(710 + round, 1);
      dev_write(op, 0, line, FULL_BE, random_data());
      wait_op(op);
      lane.fail_writes[line] = 1;
      void'(try_probe(OP_PRB_FLUSH_LINE, line));
      wait_probes();
      wait_idle("single failure");
      model.set_value(line, lane.read_mem(line));
      expected_reports++;

      // Two to six failures whose B return while stray GoAcks block the reports
      lines.delete();
      for (int i = 0; i < 2 + round % 5; i++) begin
        line = bank_line(720 + round * 8 + i, 1);
        lines.push_back(line);
        dev_write(op, i % NUM_DEV_PORTS, line, FULL_BE, random_data());
      end
      wait_idle("dirty lines");
      lane.hold_writes = 1'b1;
      foreach (lines[i]) begin
        lane.fail_writes[lines[i]] = 1;
        void'(try_probe(OP_PRB_FLUSH_LINE, lines[i]));
      end
      start = cycle;
      while (lane.writes_out != lines.size() && cycle - start < 1000) tick();
      if (lane.writes_out != lines.size()) tb_log::error("flushed write-backs did not reach the lane");
      stray_goacks = 40 + lines.size() * 4;
      tick(4);
      lane.hold_writes = 1'b0;
      wait_probes();
      wait_idle("reports");
      start = cycle;
      while ((wb_err_step.size() != 0 || stray_goacks != 0) && cycle - start < 1000) tick();
      if (wb_err_step.size() != 0) tb_log::error("failed write-backs never reported");
      foreach (lines[i]) model.set_value(lines[i], lane.read_mem(lines[i]));
      expected_reports += lines.size();
    end
    if (wb_err_checked != expected_reports) begin
      tb_log::error($sformatf(
                    "%0d WB_ERR reports checked for order, %0d failed write-backs",
                    wb_err_checked,
                    expected_reports
                    ));
    end
  endtask

  // Requests that wait behind a held fill take replay entries. The bank takes 32 of them and
  // keeps the last 4 entries for probes, which may queue behind the same fill.
  task automatic test_replay_reserve();
    localparam int unsigned SHARED = REPLAY_ROOM - PROBE_ROOM;
    line_t line;
    bank_op op;
    bank_op waiting[$];
    bank_op probes[$];
    int unsigned accepted;
    wait_init();

    // One read more than the shared room, behind a read miss whose fill is held. The
    // crossbar would stop two entries earlier, at probe_only.
    ignore_probe_only = 1'b1;
    line = bank_line(760, 2);
    lane.hold_reads = 1'b1;
    dev_read(op, 0, line);
    wait_accepted(op);
    for (int i = 0; i <= SHARED; i++) begin
      dev_read(op, i % NUM_DEV_PORTS, line, tenant_t'(i % 4));
      waiting.push_back(op);
    end
    tick(400);
    accepted = 0;
    foreach (waiting[i]) if (waiting[i].accepted) accepted++;
    if (accepted != SHARED) begin
      tb_log::error($sformatf(
                    "%0d reads waiting behind a held fill were taken, the shared replay room is %0d",
                    accepted,
                    SHARED
                    ));
    end
    if (bus.probe_only_now !== 1'b1) begin
      tb_log::error("probe_only is low with the shared replay room full");
    end
    lane.hold_reads = 1'b0;
    wait_idle("reads behind a fill");

    // The shared room taken, then the probe room, then one probe too many
    line = bank_line(761, 2);
    lane.hold_reads = 1'b1;
    dev_read(op, 1, line);
    wait_accepted(op);
    waiting.delete();
    for (int i = 0; i < SHARED; i++) begin
      dev_read(op, i % NUM_DEV_PORTS, line);
      waiting.push_back(op);
    end
    foreach (waiting[i]) wait_accepted(waiting[i]);
    for (int i = 0; i <= PROBE_ROOM; i++) begin
      probes.push_back(try_probe(i % 2 == 0 ? OP_PRB_FLUSH_LINE : OP_PRB_INV_LINE, line));
    end
    tick(400);
    accepted = 0;
    foreach (probes[i]) if (probes[i].accepted) accepted++;
    if (accepted != PROBE_ROOM) begin
      tb_log::error($sformatf(
                    "%0d probes taken with the shared replay room full, %0d entries are kept for them",
                    accepted,
                    PROBE_ROOM
                    ));
    end
    lane.hold_reads = 1'b0;
    wait_probes();
    wait_idle("probes behind a fill");
  endtask

endclass
