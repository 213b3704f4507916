// Tenant isolation at the bank's input

class tb_fair_tests extends tb_corner_tests;

  localparam tenant_t AGGRESSOR = 1;
  localparam tenant_t VICTIM = 2;
  localparam int unsigned VICTIM_PORT = 3;
  localparam int unsigned PORT_QUEUE = 4;
  localparam int unsigned HOT_LINES = 32;
  localparam int unsigned VICTIM_MISSES_OUT = 6;

  // Pipeline slots an aggressor miss that waited for an MSHR uses: its first pass, its
  // replay and its fill, the last two at two slots each
  localparam int unsigned AGGRESSOR_SLOTS = 5;

  line_t hot_lines[$];
  int unsigned next_tag;

  function new(virtual tb_bank_bus_if bus, int unsigned bank_id);
    super.new(bus, bank_id);
  endfunction

  virtual task automatic run_test();
    case (test_name)
      "tenant_hold": test_tenant_hold();
      "tenant_hold_chain": test_tenant_hold_chain();
      "tenant_hold_wbb_full": test_tenant_hold_wbb_full();
      default: super.run_test();
    endcase
  endtask

  function line_t fresh_line();
    next_tag++;
    return bank_line(pick(BANK_SETS), next_tag);
  endfunction

  // The victim sends +REQS reads from its own port, one in eight a miss to a new line while
  // fewer than six of its misses are out, the rest to lines it holds. With flood set the
  // aggressor keeps its three ports' queues full of misses to new lines.
  task automatic victim_run(input string phase, input bit flood, output real hot_rate,
                            output real miss_latency, output real aggressor_share);
    bank_op ops[$];
    bank_op op;
    int unsigned wanted;
    int unsigned issued;
    int unsigned misses_out;
    int unsigned hot_done;
    int unsigned misses_done;
    int unsigned hits_before;
    int unsigned aggressor_before;
    longint unsigned start;
    longint unsigned last;
    longint unsigned miss_cycles;
    bit miss;

    wanted = arg("REQS", 2000);
    issued = 0;
    hits_before = hits[VICTIM];
    aggressor_before = requests[AGGRESSOR];
    start = cycle;
    while (issued < wanted) begin
      misses_out = 0;
      foreach (ops[i]) begin
        if (!ops[i].answered && !hot_line(ops[i].line)) misses_out++;
      end
      if (port_q[VICTIM_PORT].size() < PORT_QUEUE) begin
        miss = issued % 8 == 7 && misses_out < VICTIM_MISSES_OUT;
        op =
            try_device(1'b0, VICTIM_PORT, miss ? fresh_line() : hot_lines[pick(HOT_LINES)], VICTIM);
        if (op != null) begin
          ops.push_back(op);
          issued++;
        end
      end
      if (flood) begin
        for (int p = 0; p < NUM_DEV_PORTS; p++) begin
          if (p == VICTIM_PORT) continue;
          while (port_q[p].size() < PORT_QUEUE) begin
            if (try_device(1'b0, p, fresh_line(), AGGRESSOR) == null) break;
          end
        end
      end
      tick();
      if (cycle - start > 200 * wanted) begin
        tb_log::error($sformatf("%s: victim issued only %0d of %0d requests", phase, issued, wanted
                      ));
        dump_state();
        return;
      end
    end

    // The victim's answers
    foreach (ops[i]) wait_op(ops[i], 5000);
    hot_done = 0;
    misses_done = 0;
    miss_cycles = 0;
    last = start;
    foreach (ops[i]) begin
      if (ops[i].answer_cycle > last) last = ops[i].answer_cycle;
      if (hot_line(ops[i].line)) begin
        hot_done++;
      end else begin
        misses_done++;
        miss_cycles += ops[i].answer_cycle - ops[i].issue_cycle;
      end
    end
    hot_rate = real'(hot_done) / real'(last - start);
    miss_latency = misses_done == 0 ? 0.0 : real'(miss_cycles) / real'(misses_done);
    aggressor_share = real'(AGGRESSOR_SLOTS * (requests[AGGRESSOR] - aggressor_before)) /
        real'(last - start);
    tb_log::info($sformatf(
                 "%s: %0d victim reads to held lines in %0d cycles (%.3f per cycle), %0d misses with mean latency %.1f cycles, bank hits %0d, aggressor requests accepted %0d, aggressor fills peak %0d",
                 phase,
                 hot_done,
                 last - start,
                 hot_rate,
                 misses_done,
                 miss_latency,
                 hits[VICTIM] - hits_before,
                 requests[AGGRESSOR] - aggressor_before,
                 lane.fills_peak[AGGRESSOR]
                 ));
    if (misses_done == 0) tb_log::error($sformatf("%s: the victim sent no misses", phase));
    if (hits[VICTIM] - hits_before < hot_done) begin
      tb_log::error($sformatf(
                    "%s: %0d reads to held lines but only %0d bank hits",
                    phase,
                    hot_done,
                    hits[VICTIM] - hits_before
                    ));
    end
  endtask

  function bit hot_line(line_t line);
    foreach (hot_lines[i]) if (hot_lines[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  // An aggressor with MSHR_MAX 4 floods the bank from three ports while the victim, with
  // MSHR_MIN 8, hits and misses from the fourth. Separate way masks keep the victim's lines.
  task automatic test_tenant_hold();
    bank_op op;
    real solo_rate;
    real solo_latency;
    real flood_rate;
    real flood_latency;
    real solo_share;
    real flood_share;
    real floor_rate;

    port_arbiter = 1'b1;
    next_tag = 16;
    lane.lat_min = 150;
    lane.lat_max = 200;
    cfg.mshr_max[AGGRESSOR] = 4;
    cfg.mshr_min[VICTIM] = 8;
    cfg.way_mask[AGGRESSOR] = 16'h00FF;
    cfg.way_mask[VICTIM] = 16'hFF00;
    wait_init();

    for (int i = 0; i < HOT_LINES; i++) begin
      hot_lines.push_back(bank_line(i * 5 % BANK_SETS, 9));
      dev_read(op, VICTIM_PORT, hot_lines[i], VICTIM);
    end
    wait_idle("warm-up");

    victim_run("alone", 1'b0, solo_rate, solo_latency, solo_share);
    wait_idle("victim alone");
    victim_run("with the aggressor", 1'b1, flood_rate, flood_latency, flood_share);
    wait_idle("aggressor drain");

    // The victim keeps 95% of its rate alone in the slots that the aggressor's own served
    // misses leave
    floor_rate = 0.95 * solo_rate * (1.0 - flood_share);
    tb_log::info($sformatf(
                 "aggressor uses %.1f%% of the slots, victim floor %.3f per cycle",
                 100.0 * flood_share,
                 floor_rate
                 ));
    if (flood_rate < floor_rate) begin
      tb_log::error($sformatf(
                    "victim reads to held lines ran at %.3f per cycle beside the aggressor, below the floor of %.3f (%.3f alone)",
                    flood_rate,
                    floor_rate,
                    solo_rate
                    ));
    end
    if (flood_latency > 1.15 * solo_latency) begin
      tb_log::error($sformatf(
                    "victim miss latency rose from %.1f to %.1f cycles beside the aggressor, more than 15%%",
                    solo_latency,
                    flood_latency
                    ));
    end
    if (lane.fills_peak[AGGRESSOR] != 4) begin
      tb_log::error($sformatf(
                    "aggressor fills peaked at %0d with MSHR_MAX 4", lane.fills_peak[AGGRESSOR]));
    end
  endtask

  // Victim reads to lines it holds, sent while the aggressor's fills are held at the lane.
  // Every one must be answered, which needs room in the replay queue.
  task automatic victim_reads_through(string what);
    bank_op ops[$];
    bank_op op;
    for (int i = 0; i < 16; i++) begin
      dev_read(op, VICTIM_PORT, hot_lines[i % hot_lines.size()], VICTIM);
      ops.push_back(op);
    end
    foreach (ops[i]) wait_op(ops[i], 3000);
    foreach (ops[i]) begin
      if (!ops[i].answered) begin
        tb_log::error($sformatf("%s: victim read %0d not answered", what, i));
        break;
      end
    end
  endtask

  // Waits until the bank holds the aggressor, or reports that it never did
  task automatic expect_held(string what, int unsigned limit = 2000);
    longint unsigned start;
    start = cycle;
    while (bus.hold_now[AGGRESSOR] !== 1'b1 && cycle - start < limit) tick();
    if (bus.hold_now[AGGRESSOR] !== 1'b1) begin
      tb_log::error($sformatf("%s: the aggressor was never held", what));
    end
  endtask

  function void hold_setup();
    port_arbiter = 1'b1;
    next_tag = 16;
    cfg.mshr_max[AGGRESSOR] = 4;
    cfg.way_mask[AGGRESSOR] = 16'h00FF;
    cfg.way_mask[VICTIM] = 16'hFF00;
  endfunction

  task automatic warm_victim();
    bank_op op;
    for (int i = 0; i < 8; i++) begin
      hot_lines.push_back(bank_line(i * 5 % BANK_SETS, 9));
      dev_read(op, VICTIM_PORT, hot_lines[i], VICTIM);
    end
    wait_idle("warm-up");
  endtask

  // The aggressor's four fills are held, two more misses wait for an MSHR, and 40 reads to
  // those two lines chain behind them. The chained reads count toward the aggressor's hold,
  // so the victim's reads still find room.
  task automatic test_tenant_hold_chain();
    line_t waiting[2];
    hold_setup();
    wait_init();
    warm_victim();
    lane.hold_reads = 1'b1;
    for (int i = 0; i < 4; i++) void'(try_device(1'b0, i % 3, fresh_line(), AGGRESSOR));
    tick(50);
    for (int i = 0; i < 2; i++) begin
      waiting[i] = fresh_line();
      void'(try_device(1'b0, i, waiting[i], AGGRESSOR));
    end
    tick(50);
    for (int i = 0; i < 40; i++) void'(try_device(1'b0, i % 3, waiting[i % 2], AGGRESSOR));
    expect_held("chained reads");
    tick(200);
    victim_reads_through("chained reads");
    tb_log::info($sformatf("aggressor requests accepted while held back: %0d",
                           requests[AGGRESSOR]));
    lane.hold_reads = 1'b0;
  endtask

  // A third tenant's flushes fill the write-back buffer, whose B are held, while the
  // aggressor's misses wait for an MSHR. Those waits are marked although a buffer claim would
  // fail, so the aggressor is held and the victim's reads still find room.
  task automatic test_tenant_hold_wbb_full();
    bank_op op;
    line_t dirty[$];
    longint unsigned start;
    hold_setup();
    wait_init();
    warm_victim();
    for (int i = 0; i < WBB_ENTRIES + 2; i++) begin
      dirty.push_back(bank_line(300 + i, 1));
      dev_write(op, i % NUM_DEV_PORTS, dirty[i], FULL_BE, random_data(), 3);
    end
    wait_idle("dirty lines");
    // Flushes get every entry but the one kept for fills of buffered lines
    lane.hold_writes = 1'b1;
    foreach (dirty[i]) void'(try_probe(OP_PRB_FLUSH_LINE, dirty[i]));
    start = cycle;
    while (lane.writes_out != WBB_ENTRIES - 1 && cycle - start < 2000) tick();
    if (lane.writes_out != WBB_ENTRIES - 1) begin
      tb_log::error($sformatf("%0d write-backs at the lane, %0d expected", lane.writes_out,
                              WBB_ENTRIES - 1));
    end
    lane.hold_reads = 1'b1;
    for (int i = 0; i < 40; i++) void'(try_device(1'b0, i % 3, fresh_line(), AGGRESSOR));
    expect_held("misses beside a full buffer");
    tick(200);
    victim_reads_through("misses beside a full buffer");
    lane.hold_reads  = 1'b0;
    lane.hold_writes = 1'b0;
    wait_probes();
  endtask

endclass
