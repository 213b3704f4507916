// Tenant hold while the write-back buffer is starved

class tb_hold_tests extends tb_wbfair_tests;

  localparam tenant_t STREAM_TENANT = 5;
  localparam tenant_t HIT_TENANT = 2;
  localparam int unsigned HIT_PORT = 3;
  localparam int unsigned HIT_LINES = 16;
  localparam int unsigned STREAM_SETS = 32;
  localparam int unsigned EVICTS = 4;
  localparam tenant_t FILL_TENANT = 6;

  bit hits_running;
  bit hits_done;
  longint unsigned hit_max;
  longint unsigned hit_sum;
  int unsigned hit_count;

  function new(virtual tb_bank_bus_if bus, int unsigned bank_id);
    super.new(bus, bank_id);
  endfunction

  virtual task automatic run_test();
    case (test_name)
      "wbb_starve_victim": test_starve_victim(1'b0);
      "wbb_starve_owner": test_starve_victim(1'b1);
      default: super.run_test();
    endcase
  endtask

  // One read at a time to lines the hit tenant holds, timed from the push into its port
  // queue to the answer
  task automatic hit_loop(line_t lines[$]);
    bank_op op;
    longint unsigned latency;
    hit_max = 0;
    hit_sum = 0;
    hit_count = 0;
    hits_done = 1'b0;
    while (hits_running) begin
      dev_read(op, HIT_PORT, lines[pick(lines.size())], HIT_TENANT);
      wait_op(op, 50000);
      if (!op.answered) break;
      latency = op.answer_cycle - op.issue_cycle;
      if (latency > hit_max) hit_max = latency;
      hit_sum += latency;
      hit_count++;
    end
    hits_done = 1'b1;
  endtask

  // Tenant 5 has one way, and 31 streams on ports 0 to 2 each read a line and then write it,
  // alternating between two dirty lines of their set, as in wbb_kept_starve_read. Host
  // DirtyEvicts, one after another, each find only the kept entry free and starve the buffer,
  // so the streams' reads are held. Tenant 2 reads lines it holds in its own ways from port 3
  // all the while. S0 takes a new request only when no fill or replay is waiting, so a hit
  // waits for the ops already in the bank. The streams are closed loops with one op each in
  // the bank, and we allow each op its first pass, two replays and its fill at two slots
  // each. So the worst hit latency must stay within the worst alone plus 8 cycles per stream.
  // Without the hold the replay queue falls to its probe reserve and the hits wait for a B,
  // up to one write-back latency. Each DirtyEvict must finish within 2L + 250 cycles. With
  // fill_streams set, +FILLS streams of tenant 6 (one way of its own, 6 unless given) also
  // read new lines and write them whole, so each of their fills comes from memory with a
  // dirty victim and competes with the DirtyEvict for the second free entry.
  task automatic test_starve_victim(bit fill_streams);
    line_t first[STREAM_SETS];
    line_t second[STREAM_SETS];
    line_t evict_lines[EVICTS];
    line_t hot[$];
    bank_op op;
    bank_op ops[$];
    longint unsigned start;
    longint unsigned solo_max;
    real solo_mean;
    int unsigned streams;
    int unsigned fills;
    int unsigned latency;
    int unsigned bound;
    int unsigned evicts_late;
    int unsigned evict_bound;
    longint unsigned evict_worst;

    port_arbiter = 1'b1;
    streams = arg("STREAMS", 31);
    fills = fill_streams ? arg("FILLS", 6) : 0;
    latency = arg("WLAT", 1000);
    cycle_limit = 400000;
    wb_err_in_order = 1'b0;
    cfg.way_mask[STREAM_TENANT] = 16'h0001;
    cfg.way_mask[HIT_TENANT] = 16'hFF00;
    cfg.way_mask[FILL_TENANT] = 16'h0002;
    wait_init();

    // Lines of the hit tenant, the host's E lines and the streams' dirty lines
    for (int i = 0; i < HIT_LINES; i++) begin
      hot.push_back(bank_line(600 + i * 7, 9));
      dev_read(op, HIT_PORT, hot[i], HIT_TENANT);
      ops.push_back(op);
    end
    for (int i = 0; i < EVICTS; i++) begin
      evict_lines[i] = bank_line(900 + i * 3, 1);
      void'(host.request(OP_H_RDOWN, evict_lines[i], 4));
      wait_host(evict_lines[i]);
      host.modify(evict_lines[i]);
    end
    for (int s = 0; s < STREAM_SETS; s++) begin
      first[s]  = bank_line(400 + s, 1);
      second[s] = bank_line(400 + s, 2);
      dev_write(op, s % 3, first[s], FULL_BE, random_data(), STREAM_TENANT);
      ops.push_back(op);
      dev_write(op, s % 3, second[s], FULL_BE, random_data(), STREAM_TENANT);
      ops.push_back(op);
    end
    foreach (ops[i]) wait_op(ops[i]);
    wait_idle("setup");
    lane.lat_min = latency;
    lane.lat_max = latency;

    // Hits alone
    hits_running = 1'b1;
    fork
      hit_loop(hot);
    join_none
    tick(2000);
    hits_running = 1'b0;
    while (!hits_done) tick();
    wait_idle("hits alone");
    solo_max = hit_max;
    solo_mean = hit_count == 0 ? 0.0 : real'(hit_sum) / real'(hit_count);
    tb_log::info($sformatf("hits alone: %0d, mean %.1f cycles, worst %0d", hit_count, solo_mean,
                           solo_max));
    if (hit_count == 0) tb_log::error("no hits alone");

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
            dev_read(mine, k % 3, (n % 2 == 0) ? first[k] : second[k], STREAM_TENANT);
            wait_op(mine, 50000);
            dev_write(mine, k % 3, (n % 2 == 0) ? first[k] : second[k], random_be(),
                      random_data(), STREAM_TENANT);
            wait_op(mine, 50000);
            n++;
            stream_writes++;
          end
        end
      join_none
    end
    if (fill_streams) begin
      for (int s = 0; s < fills; s++) begin
        fork
          automatic int unsigned k = s;
          begin
            bank_op mine;
            line_t line;
            int unsigned n;
            n = 0;
            while (streams_running) begin
              line = bank_line(700 + k, 16 + n);
              dev_read(mine, k % 3, line, FILL_TENANT);
              wait_op(mine, 50000);
              dev_write(mine, k % 3, line, FULL_BE, random_data(), FILL_TENANT);
              wait_op(mine, 50000);
              n++;
            end
          end
        join_none
      end
    end
    tick(3000);

    // Hits beside the streams, while the DirtyEvicts starve the buffer
    hits_running = 1'b1;
    fork
      hit_loop(hot);
    join_none
    evicts_late = 0;
    evict_worst = 0;
    evict_bound = 2 * latency + 250;
    for (int i = 0; i < EVICTS; i++) begin
      start = cycle;
      void'(host.request(OP_H_DIRTYEVICT, evict_lines[i], 4));
      while (host.busy(evict_lines[i]) && cycle - start < 30000) tick();
      tb_log::info($sformatf("DirtyEvict %0d took %0d cycles", i, cycle - start));
      if (host.busy(evict_lines[i]) || cycle - start > evict_bound) evicts_late++;
      if (cycle - start > evict_worst) evict_worst = cycle - start;
      tick(500);
    end
    hits_running = 1'b0;
    streams_running = 1'b0;
    while (!hits_done) tick();

    bound = solo_max + 8 * (streams + fills);
    tb_log::info($sformatf(
                 "hits beside starved streams: %0d, mean %.1f cycles, worst %0d, bound %0d, stream writes %0d",
                 hit_count,
                 hit_count == 0 ? 0.0 : real'(hit_sum) / real'(hit_count),
                 hit_max,
                 bound,
                 stream_writes
                 ));
    expect_true(evicts_late == 0, $sformatf(
                "%0d of %0d DirtyEvicts took longer than %0d cycles (worst %0d)", evicts_late,
                EVICTS, evict_bound, evict_worst));
    expect_true(hit_count != 0, "no hits beside the streams");
    expect_true(hit_max <= bound, $sformatf(
                "a hit of tenant %0d waited %0d cycles beside the starved streams, bound %0d",
                HIT_TENANT, hit_max, bound));
    for (int i = 0; i < EVICTS; i++) wait_host(evict_lines[i], 20000);
    wait_idle("streams");
  endtask

endclass
