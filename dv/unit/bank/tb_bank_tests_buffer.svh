// Write-back buffer tests: queries from the migration engine, error reports, replay room

class tb_buffer_tests extends tb_host_tests;

  function new(virtual tb_bank_bus_if bus, int unsigned bank_id);
    super.new(bus, bank_id);
  endfunction

  virtual task automatic run_test();
    case (test_name)
      "wbb_query": test_wbb_query();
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

endclass
