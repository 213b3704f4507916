// Decisions that random traffic rarely reaches: claims on a line's own buffer entry, host
// requests at the MSHR limit, a zero way mask and host answers out of turn

class tb_corner_tests extends tb_order_tests;

  function new(virtual tb_bank_bus_if bus, int unsigned bank_id);
    super.new(bus, bank_id);
  endfunction

  virtual task automatic run_test();
    case (test_name)
      "wbb_claim_hit": test_wbb_claim_hit();
      "host_mshr_limit": test_host_mshr_limit();
      "way_mask_zero": test_way_mask_zero();
      "host_answer_unexpected": test_host_answer_unexpected();
      default: super.run_test();
    endcase
  endtask

  // A dirty line evicted by a one-way tenant leaves an entry that the refusing lane keeps
  // unsent, and a full-line write of another tenant then puts the line back in the bank, dirty
  // and of unknown bias, in way 1
  task automatic dirty_over_entry(line_t line, line_t evictor);
    bank_op op;
    dev_write(op, 0, line, FULL_BE, random_data(), 5);
    wait_op(op);
    dev_write(op, 1, evictor, FULL_BE, random_data(), 5);
    wait_op(op);
    dev_write(op, 2, line, FULL_BE, random_data(), 6);
    wait_op(op);
  endtask

  // Every write-back must stay in the buffer until the lane takes writes again
  function void check_unsent(line_t line, string what);
    if (lane.writes_of(line) != 0) begin
      tb_log::error($sformatf(
                    "%s: line %08h was written back while the lane refuses writes", what, line));
    end
  endfunction

  // Claims that find the line's own unsent entry take it over with the newer data, so memory
  // gets one write-back of the newest version. Flushed lines fill the lane queue first, because
  // a write-back that has left the buffer for that queue counts as sent. No test line needs the
  // lane while it refuses writes, since fills queue behind the refused write-backs.
  task automatic test_wbb_claim_hit();
    line_t  line;
    line_t  owned;
    bank_op op;
    wait_init();
    cfg.way_mask[5] = 16'h0001;
    cfg.way_mask[6] = 16'h0002;

    // A dirty line of known bias for the RdOwn and DirtyEvict below
    owned = bank_line(833, 1);
    dev_read(op, 0, owned);
    wait_op(op);
    dev_write(op, 0, owned, random_be(), random_data());
    wait_op(op);
    for (int i = 0; i < 8; i++) begin
      dev_write(op, i % NUM_DEV_PORTS, bank_line(835, 1 + i), FULL_BE, random_data());
      wait_op(op);
    end
    wait_idle("setup");

    lane.block_writes = 1'b1;
    for (int i = 0; i < 8; i++) void'(try_probe(OP_PRB_FLUSH_LINE, bank_line(835, 1 + i)));
    tick(100);

    // Line flush
    line = bank_line(830, 1);
    dirty_over_entry(line, bank_line(830, 2));
    void'(try_probe(OP_PRB_FLUSH_LINE, line));
    tick(50);
    check_unsent(line, "line flush");

    // Way flush of way 1, which holds the line
    line = bank_line(831, 1);
    dirty_over_entry(line, bank_line(831, 2));
    void'(try_probe(OP_PRB_FLUSH_WAY, way_probe_line(831, 1)));
    tick(50);
    check_unsent(line, "way flush");

    // DirtyEvict of a line whose RdOwn left the bank's dirty copy unsent in the buffer
    void'(host.request(OP_H_RDOWN, owned, 4));
    wait_host(owned);
    if (host.state_of(owned) != HOST_E) begin
      tb_log::error($sformatf(
                    "RdOwn of line %08h left the host in %s", owned, host.state_of(owned).name()));
    end else begin
      host.modify(owned);
      void'(host.request(OP_H_DIRTYEVICT, owned, 4));
      wait_host(owned);
    end
    check_unsent(owned, "DirtyEvict");

    // A host read of a line of unknown bias moves the line out to its entry first. Its
    // bias read then waits for the lane to take writes again.
    line = bank_line(832, 1);
    dirty_over_entry(line, bank_line(832, 2));
    void'(host.request(OP_H_RDSHARED, line, 4));
    tick(100);
    check_unsent(line, "host read of unknown bias");

    lane.block_writes = 1'b0;
    wait_host(line);
    wait_probes();
    wait_idle("claims on unsent entries");
    for (int i = 0; i < 4; i++) begin
      line = bank_line(830 + i, 1);
      if (lane.writes_of(line) != 1) begin
        tb_log::error(
            $sformatf(
            "line %08h was written back %0d times, once expected", line, lane.writes_of(line)));
      end
    end
  endtask

  // A host request of a tenant at MSHR_MAX waits for one of its own fills to return
  task automatic test_host_mshr_limit();
    line_t  shared_line;
    line_t  owned_line;
    bank_op op;
    wait_init();
    cfg.mshr_max[1] = 2;
    lane.hold_reads = 1'b1;
    dev_read(op, 0, bank_line(840, 1), 1);
    dev_read(op, 1, bank_line(840, 2), 1);
    settle();
    shared_line = bank_line(841, 1);
    owned_line  = bank_line(841, 2);
    void'(host.request(OP_H_RDSHARED, shared_line, 1));
    void'(host.request(OP_H_RDOWN, owned_line, 1));
    settle();
    if (lane.fills_out[1] != 2) begin
      tb_log::error($sformatf("tenant 1 has %0d fills in flight with MSHR_MAX 2", lane.fills_out[1]
                    ));
    end
    if (!host.busy(shared_line) || !host.busy(owned_line)) begin
      tb_log::error("a host request of a tenant at MSHR_MAX was answered before a fill returned");
    end
    lane.hold_reads = 1'b0;
    wait_host(shared_line);
    wait_host(owned_line);
    if (host.state_of(shared_line) != HOST_S || host.state_of(owned_line) != HOST_E) begin
      tb_log::error($sformatf(
                    "host holds %s and %s after RdShared and RdOwn",
                    host.state_of(
                        shared_line
                    ).name(),
                    host.state_of(
                        owned_line
                    ).name()
                    ));
    end
    wait_idle("host requests at the limit");
  endtask

  // WAY_MASK 0 acts as 0xFFFF, so sixteen lines of one set all stay in the bank
  task automatic test_way_mask_zero();
    bank_op op;
    int unsigned reads_before;
    wait_init();
    cfg.way_mask[3] = '0;
    for (int i = 0; i < BANK_WAYS; i++) begin
      dev_read(op, i % NUM_DEV_PORTS, bank_line(850, 1 + i), 3);
      wait_op(op);
    end
    reads_before = lane.total_fills;
    for (int i = 0; i < BANK_WAYS; i++) begin
      dev_read(op, i % NUM_DEV_PORTS, bank_line(850, 1 + i), 3);
      wait_op(op);
    end
    if (lane.total_fills != reads_before) begin
      tb_log::error($sformatf(
                    "%0d of 16 lines of a tenant with WAY_MASK 0 missed when read again",
                    lane.total_fills - reads_before
                    ));
    end
    wait_idle("zero way mask");
  endtask

  // A dirty snoop answer from a host that holds the line shared is logged and dropped, and a
  // CleanEvict of a line that has no filter entry gets its Cmp without a fault
  task automatic test_host_answer_unexpected();
    line_t line;
    bank_op op;
    int unsigned writes_before;
    wait_init();

    for (int round = 0; round < 2; round++) begin
      line = bank_line(860 + round, 1);
      void'(host.request(OP_H_RDSHARED, line, 4));
      wait_host(line);
      host.dirty_from_s[line] = 1'b1;
      expected_host_unexpected++;
      writes_before = lane.writes_of(line);
      // A partial write in the first round, a full one in the second
      dev_write(op, round, line, round == 0 ? random_be() : FULL_BE, random_data());
      wait_op(op);
      tick(20);
      if (!fault_seen_for(line)) begin
        tb_log::error($sformatf(
                      "dirty snoop answer for shared line %08h raised no HOST_UNEXPECTED", line));
      end
      if (lane.writes_of(line) != writes_before) begin
        tb_log::error($sformatf(
                      "dirty snoop answer for shared line %08h was written to memory", line));
      end
      dev_read(op, 2, line);
      wait_op(op);
    end

    line = bank_line(862, 1);
    host.state[line] = HOST_S;
    host.copy_live[line] = 1'b1;
    host.ever_granted[line] = 1'b1;
    void'(host.request(OP_H_CLEANEVICT, line, 4));
    wait_host(line);
    tick(20);
    if (fault_seen_for(line)) begin
      tb_log::error($sformatf("CleanEvict of unlisted line %08h raised HOST_UNEXPECTED", line));
    end
    dev_read(op, 3, line);
    wait_op(op);
    wait_idle("unexpected host answers");
  endtask

endclass
