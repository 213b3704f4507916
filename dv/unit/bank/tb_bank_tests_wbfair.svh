// Write-back issue under a lane that refuses chosen entries, and reads after a lost write-back

class tb_wbfair_tests extends tb_scrub_tests;

  // The lane model refuses the victim entry's offers for at most this many cycles in a row
  localparam int unsigned VICTIM_RELENT = 4;
  // Longest wait from an offer to its acceptance that the test allows
  localparam int unsigned OFFER_WAIT_BOUND = 32;

  bit refuse_victim;
  int unsigned victim_entry;
  int unsigned victim_streak;
  int unsigned victim_refusals;

  function new(virtual tb_bank_bus_if bus, int unsigned bank_id);
    super.new(bus, bank_id);
  endfunction

  virtual task automatic run_test();
    case (test_name)
      "wbb_offer_refused": test_wbb_offer_refused();
      "wb_err_read_after": test_wb_err_read_after();
      default: super.run_test();
    endcase
  endtask

  // The lane looks at the entry the buffer will offer next. It keeps its request queue
  // full when that is the victim, and otherwise lets one request out when the queue would
  // be full, half of the time. After VICTIM_RELENT refusals in a row it lets the victim
  // through, so a buffer that offers a refused entry again gets it out within a few cycles.
  virtual function bit lane_ready();
    bit victim_next;
    if (!refuse_victim) return super.lane_ready();
    victim_next = bus.wb_next_valid_now && int'(bus.wb_next_idx_now) == victim_entry;
    if (victim_next) begin
      victim_streak++;
      if (victim_streak > VICTIM_RELENT) return 1'b1;
      if (bus.lane_queue_next_now >= akm_bank_pkg::LANE_OUT_DEPTH) victim_refusals++;
      return 1'b0;
    end
    victim_streak = 0;
    return bus.lane_queue_next_now >= akm_bank_pkg::LANE_OUT_DEPTH && chance(50);
  endfunction

  // Tenant 5 has one way, so every full-line write to a new tag of a set evicts the dirty
  // line written there before. The buffer is filled first, then 480 more writes stream in
  // while the lane refuses entry 3 at each of its offers and drains at about half a line
  // per cycle, so other entries are always ready to pass it.
  task automatic test_wbb_offer_refused();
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
    victim_entry = 3;
    victim_streak = 0;
    victim_refusals = 0;
    refuse_victim = 1'b1;
    for (int tag = 2; tag < 12; tag++) begin
      for (int i = 0; i < 48; i++) begin
        dev_write(op, i % NUM_DEV_PORTS, bank_line(600 + i, tag), FULL_BE, random_data(), 5);
      end
    end
    wait_idle("drain");
    refuse_victim = 1'b0;

    tb_log::info($sformatf(
                 "victim entry %0d refused %0d times, longest wait from offer to acceptance %0d cycles",
                 victim_entry,
                 victim_refusals,
                 bus.wb_offer_wait_max
                 ));
    if (victim_refusals == 0) tb_log::error("the lane never refused the victim entry");
    if (bus.wb_offer_wait_max > OFFER_WAIT_BOUND) begin
      tb_log::error($sformatf(
                    "a write-back waited %0d cycles from its offer to its acceptance, bound %0d",
                    bus.wb_offer_wait_max,
                    OFFER_WAIT_BOUND
                    ));
    end
  endtask

  // A device read fills from a failed entry and leaves a clean bank copy of the lost data,
  // which the scrub must drop. A second read that reaches the bank after the WB_ERR, while
  // the model still holds the lost data as the newest version, must get memory's data.
  task automatic test_wb_err_read_after();
    line_t line;
    bank_op read;
    int unsigned served_before;
    wait_init();
    for (int round = 0; round < 2; round++) begin
      line = bank_line(620 + round, 1);
      dirty_known(line, 0);
      lane.fail_writes[line] = 1;
      lane.hold_writes = 1'b1;
      void'(host.request(OP_H_RDOWN, line, 4));
      wait_host(line);
      dev_read(read, 1, line);
      wait_op(read);
      lane.hold_writes = 1'b0;
      wait_wb_errors(round + 1, "failed write-back of a line read since");
      wait_idle("scrub");
      served_before = tb_log::seen("device read served from memory after a lost write-back");
      dev_read(read, 2, line);
      wait_op(read);
      expect_true(tb_log::seen("device read served from memory after a lost write-back") ==
                  served_before + 1, $sformatf(
                  "round %0d: read of line %08h after its WB_ERR was not served from memory",
                  round, line));
      check_one_value(line, 1'b0, $sformatf("round %0d", round));
    end
  endtask

endclass
