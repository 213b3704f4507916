// Top-level tests, chosen by +TEST=<name>

class tb_tests;
  tb_env env;
  bit used_lines[line_t];
  bit used_groups[longint unsigned];

  function new(tb_env env);
    this.env = env;
  endfunction

  // A line no earlier step of the test has touched, whose 16-page table line is fresh too
  function line_t fresh_line();
    line_t line;
    do begin
      line = {$urandom};
    end while (used_lines.exists(
        line
    ) || used_groups.exists(
        page_of(line) / ENTRIES_PER_TABLE_LINE
    ));
    used_lines[line] = 1;
    used_groups[page_of(line)/ENTRIES_PER_TABLE_LINE] = 1;
    return line;
  endfunction

  function void directed_mode();
    foreach (env.dev[p]) begin
      env.dev[p].valid_percent  = 100;
      env.dev[p].rready_percent = 100;
      env.dev[p].bready_percent = 100;
    end
    env.host.send_percent = 100;
    env.host.data_percent = 100;
  endfunction

  // Deliberate faults in the environment itself, which must make a test fail
  function void arm_selfcheck();
    string kind;
    int unsigned at = 1;
    if (!$value$plusargs("SELFCHECK=%s", kind)) return;
    void'($value$plusargs("SELFCHECK_AT=%d", at));
    case (kind)
      "model_write": env.ctx.model.corrupt_write = at;
      "host_copy": env.host.corrupt_load = at;
      "axi_hold": env.dev[0].withdraw_stalled_ar = 1;
      "frame_copy": env.ctx.tiers.corrupt_frame_write = at;
      default: tb_log::error($sformatf("unknown self-check '%s'", kind));
    endcase
    $display("selfcheck: %s armed, this run must fail", kind);
  endfunction

  task run(string name);
    arm_selfcheck();
    env.host.trace = $test$plusargs("TRACE_HOST");
    env.ctx.tiers.trace = $test$plusargs("TRACE_TIERS");
    case (name)
      "apb_smoke": apb_smoke();
      "apb_tiering": apb_tiering();
      "rand_coherence": rand_coherence();
      "snoop_dirty_evict": snoop_dirty_evict();
      "snoop_clean_evict": snoop_clean_evict();
      "snoop_rdown_shared": snoop_rdown_shared();
      "sf_evict_cross": sf_evict_cross();
      "host_vs_device_miss": host_vs_device_miss();
      "host_wrline_partial": host_wrline_partial();
      "host_rdown_dirty": host_rdown_dirty();
      "same_id_goack": same_id_goack();
      "dev_bias": dev_bias();
      "reset_mid_traffic": reset_mid_traffic();
      "reset_host_handshake": reset_host_handshake();
      "mem_errors": mem_errors();
      "decerr": decerr();
      "throughput": throughput();
      "flush_under_traffic": flush_under_traffic();
      "model_invalidate_in_flight": model_invalidate_in_flight();
      default: run_other(name);
    endcase
  endtask

  virtual task run_other(string name);
    tb_log::error($sformatf("unknown test '%s'", name));
  endtask

  function void require_cover(string name, int unsigned least = 1);
    tb_log::check(
        tb_log::seen(name) >= least, $sformatf(
        "cover point %s reached %0d times, want at least %0d", name, tb_log::seen(name), least));
  endfunction

  task expect_no_faults();
    tb_fault_t faults[$];
    env.read_faults(faults);
    foreach (faults[i]) begin
      tb_log::error($sformatf(
                    "unexpected fault %s source %0d line %h",
                    faults[i].kind.name(),
                    faults[i].source,
                    faults[i].line
                    ));
    end
  endtask

  // Device read of one line, checked by the scoreboard
  task check_line(line_t line, int port = 0);
    tb_axi_txn txn = env.dev[port].read_line(line, 7, 0);
    env.wait_txn(txn);
  endtask

  // Host read of one line, checked by the scoreboard, then dropped again
  task host_check_line(line_t line);
    tb_host_req req = env.host.request(HREQ_RDSHARED, line, 0, '0, '0, 0);
    env.wait_req(req);
    if (env.host.state_of(line) == HOST_S) begin
      env.host.load(line, env.now);
      env.host.drop(line);
    end
  endtask

  // Flushes one line and compares memory with the model
  task check_written_back(line_t line);
    line_data_t want;
    tb_sparse_mem mem;
    longint unsigned mem_line;
    env.flush(line, line, 0);
    env.home_of(line, mem, mem_line);
    if (!env.ctx.model.settled_value(line, want)) begin
      tb_log::error($sformatf("line %h has no single settled value to compare", line));
    end else begin
      tb_log::check(mem.peek(mem_line) == want, $sformatf(
                    "line %h after flush: memory %h, model %h", line, mem.peek(mem_line), want));
    end
  endtask

  // Reads the fault queue and judges each HOST_BIAS fault against the bias model. Other faults
  // are returned to the caller.
  task collect_bias_faults(ref tb_fault_t others[$], input bit quiet = 0);
    tb_fault_t faults[$];
    logic [APB_DATA_W-1:0] status;
    env.apb.read(REG_INT_STATUS, status);
    tb_log::check(!status[INT_FAULT_OVERFLOW],
                  "fault queue overflowed, so HOST_BIAS faults may have been lost");
    if (status[INT_FAULT_OVERFLOW]) env.apb.write(REG_INT_STATUS, 32'h1 << INT_FAULT_OVERFLOW);
    env.read_faults(faults, FAULT_DEPTH + 1, quiet);
    foreach (faults[i]) begin
      if (faults[i].kind != FLT_HOST_BIAS) begin
        others.push_back(faults[i]);
        continue;
      end
      tb_log::check(env.ctx.bias.host_bias_fault_ok(faults[i].line, faults[i].tenant,
                                                    faults[i].source), $sformatf(
                    "HOST_BIAS source %0d tenant %0d line %h matches no host request to a device-biased page",
                    faults[i].source, faults[i].tenant, faults[i].line));
      env.ctx.bias.fault_needed.delete(page_of(faults[i].line));
      tb_log::count("flip_host_bias_fault");
    end
  endtask

  // Every flip that host requests asked for has logged HOST_BIAS for one of them
  function void check_bias_faults_seen(string when);
    foreach (env.ctx.bias.fault_needed[page]) begin
      tb_log::error($sformatf(
                    "%s: no HOST_BIAS for page %h, to which the host sent requests while it was device-biased",
                    when, page));
    end
    env.ctx.bias.fault_needed.delete();
  endfunction

  task host_take(line_t line, akm_hreq_e op);
    tb_host_req req = env.host.request(op, line, 0, '0, '0, 0);
    env.wait_req(req);
  endtask

  // -------------------------------------------------------------------------

  // Every fault queued is a refused write, and there are as many as expected
  task expect_refusals(int unsigned count);
    tb_fault_t faults[$];
    env.cycles(4);
    env.read_faults(faults);
    tb_log::check(faults.size() == count, $sformatf(
                  "%0d faults after %0d refused writes", faults.size(), count));
    foreach (faults[i]) begin
      tb_log::check(faults[i].kind == FLT_CFG_REFUSED, $sformatf(
                    "fault %s where a refused write was expected", faults[i].kind.name()));
    end
  endtask

  task apb_smoke();
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] unused;
    bit slverr;
    int unsigned refusals = 0;
    line_t lines[$];
    tb_axi_txn txns[$];
    logic [APB_ADDR_W-1:0] tenant_regs[$] = '{16'h00, 16'h04, 16'h08, 16'h10, 16'h14};
    logic [APB_DATA_W-1:0] tenant_masks[$] = '{
        32'hFFFF,
        32'hFF,
        32'hFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF
    };
    logic [APB_DATA_W-1:0] tenant_resets[$] = '{32'hFFFF, 32'h0, 32'd128, 32'h0, 32'h0};

    env.apply_reset(8);
    env.apb.expect_reg(REG_ID, 32'h414B4D01, "ID");
    env.apb.expect_reg(REG_REMAP_BASE, 32'(RESET_REMAP_BASE), "REMAP_BASE");
    env.apb.expect_reg(REG_FRAME_TABLE_BASE, 32'(RESET_FRAME_TABLE_BASE), "FRAME_TABLE_BASE");
    env.apb.expect_reg(REG_BITMAP_BASE, 32'(RESET_BITMAP_BASE), "BITMAP_BASE");
    env.apb.expect_reg(REG_FRAME_FIRST, 32'(RESET_FRAME_FIRST), "FRAME_FIRST");
    env.apb.expect_reg(REG_FRAME_COUNT, 32'(RESET_FRAME_COUNT), "FRAME_COUNT");
    env.apb.expect_reg(REG_INT_STATUS, 32'h0, "INT_STATUS");
    env.apb.expect_reg(REG_INT_ENABLE, 32'h0, "INT_ENABLE");
    env.apb.read(REG_FAULT_COUNT, data);
    if (data != 0) begin
      tb_fault_t faults[$];
      tb_log::error($sformatf("FAULT_COUNT reads %0d right after reset", data));
      env.read_faults(faults);
    end
    env.apb.expect_reg(REG_FLUSH_LO, 32'h0, "FLUSH_LO");
    env.apb.expect_reg(REG_FLUSH_HI, 32'h0, "FLUSH_HI");
    for (int t = 0; t < NUM_TENANTS; t++) begin
      foreach (tenant_regs[i]) begin
        env.apb.expect_reg(REG_TENANT_BASE + TENANT_STRIDE * t + tenant_regs[i], tenant_resets[i],
                           $sformatf("tenant %0d register +%h", t, tenant_regs[i]));
      end
    end
    env.wait_traffic(5000);
    env.apb.expect_reg(REG_STATUS, 32'hF, "STATUS after start-up");

    // Read-write registers keep their field bits only
    begin
      logic [APB_ADDR_W-1:0] regs[$] = '{
          REG_REMAP_BASE,
          REG_FRAME_TABLE_BASE,
          REG_BITMAP_BASE,
          REG_FRAME_FIRST,
          REG_FRAME_COUNT,
          REG_FLUSH_LO,
          REG_FLUSH_HI,
          REG_INT_ENABLE
      };
      logic [APB_DATA_W-1:0] masks[$] = '{
          32'h3F_FFFF,
          32'h3F_FFFF,
          32'h3F_FFFF,
          32'h3F_FFFF,
          32'h7F_FFFF,
          32'hFFFF_FFFF,
          32'hFFFF_FFFF,
          32'h7
      };
      foreach (regs[i]) begin
        logic [APB_DATA_W-1:0] old;
        logic [APB_DATA_W-1:0] value = $urandom;
        env.apb.read(regs[i], old);
        env.apb.write(regs[i], value);
        env.apb.expect_reg(regs[i], value & masks[i], $sformatf("register %h after write", regs[i]
                           ));
        env.apb.write(regs[i], old);
      end
      // With every other minimum at 0, an MSHR_MIN above 127 or an MSHR_MAX
      // of 0 breaks the configuration limits and is refused
      for (int t = 0; t < NUM_TENANTS; t += 5) begin
        foreach (tenant_regs[i]) begin
          logic [APB_ADDR_W-1:0] addr = REG_TENANT_BASE + TENANT_STRIDE * t + tenant_regs[i];
          logic [APB_DATA_W-1:0] value = $urandom;
          bit refused = (tenant_regs[i] == 16'h04 && value[7:0] > 8'd127)
              || (tenant_regs[i] == 16'h08 && value[7:0] == 8'd0);
          env.apb.access(1, addr, value, unused, slverr);
          tb_log::check(slverr == refused, $sformatf(
                        "write of %h to tenant register %h answered PSLVERR %0d", value, addr,
                        slverr));
          env.apb.expect_reg(addr, refused ? tenant_resets[i] : value & tenant_masks[i],
                             $sformatf("tenant register %h", addr));
          env.apb.write(addr, tenant_resets[i]);
          refusals += int'(refused);
        end
      end
      expect_refusals(refusals);
    end

    // Unmapped addresses answer PSLVERR
    begin
      logic [APB_ADDR_W-1:0] holes[$] = '{16'h008, 16'h0F0, 16'h1400, 16'h2000, 16'hFFFC};
      foreach (holes[i]) begin
        env.apb.access(0, holes[i], '0, unused, slverr);
        tb_log::check(slverr, $sformatf("read of unmapped %h gave no PSLVERR", holes[i]));
      end
    end

    // Hit and miss counters of one tenant: every line misses once, then hits once
    for (int i = 0; i < 16; i++) lines.push_back(fresh_line());
    directed_mode();
    foreach (lines[i]) txns.push_back(env.dev[i%NUM_DEV_PORTS].read_line(lines[i], 1, 5));
    foreach (txns[i]) env.wait_txn(txns[i]);
    txns.delete();
    foreach (lines[i]) txns.push_back(env.dev[(i+1)%NUM_DEV_PORTS].read_line(lines[i], 1, 5));
    foreach (txns[i]) env.wait_txn(txns[i]);
    env.apb.expect_reg(REG_TENANT_BASE + TENANT_STRIDE * 5 + 16'h14, 32'd16, "tenant 5 MISSES");
    env.apb.expect_reg(REG_TENANT_BASE + TENANT_STRIDE * 5 + 16'h10, 32'd16, "tenant 5 HITS");
    env.apb.expect_reg(REG_TENANT_BASE + TENANT_STRIDE * 6 + 16'h10, 32'd0, "tenant 6 HITS");
    env.apb.write(REG_TENANT_BASE + TENANT_STRIDE * 5 + 16'h10, 32'd7);
    env.apb.expect_reg(REG_TENANT_BASE + TENANT_STRIDE * 5 + 16'h10, 32'd7, "tenant 5 HITS set");

    // Flush done raises irq when enabled
    env.apb.write(REG_INT_ENABLE, 32'h1 << INT_FLUSH_DONE);
    env.apb.write(REG_FLUSH_LO, lines[0]);
    env.apb.write(REG_FLUSH_HI, lines[0]);
    env.apb.write(REG_FLUSH_CMD, 32'h1);
    env.cycles(200);
    env.apb.expect_reg(REG_INT_STATUS, 32'h1 << INT_FLUSH_DONE, "INT_STATUS after a flush");
    tb_log::check(env.sys.irq === 1'b1, "irq low with FLUSH_DONE set and enabled");
    env.apb.write(REG_INT_STATUS, 32'h1 << INT_FLUSH_DONE);
    env.apb.expect_reg(REG_INT_STATUS, 32'h0, "INT_STATUS after W1C");
    env.cycles(2);
    tb_log::check(env.sys.irq === 1'b0, "irq high after FLUSH_DONE was cleared");
    env.apb.write(REG_INT_ENABLE, 32'h0);
    check_line(lines[0]);
  endtask

  // Tiering registers: reset values and field masks
  task apb_tiering();
    int unsigned refusals = 0;
    logic [APB_ADDR_W-1:0] global_regs[$] = '{
        REG_ALLOC_STATUS,
        REG_FLIP_PAGE,
        REG_FLIP_STATUS,
        REG_TIER_CTRL,
        REG_EPOCH_CYCLES,
        REG_FREE_WATERMARK,
        REG_DROPPED_CANDIDATES,
        REG_UNTRACKED
    };
    logic [APB_DATA_W-1:0] global_resets[$] = '{
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'd65536,
        32'd16,
        32'h0,
        32'h0
    };
    // Zero marks a read-only register
    logic [APB_DATA_W-1:0] global_masks[$] = '{
        32'h0,
        32'h3FF_FFFF,
        32'h0,
        32'h3,
        32'hFF_FFFF,
        32'h7F_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF
    };
    logic [APB_ADDR_W-1:0] tenant_regs[$] = '{
        16'h18,
        16'h1C,
        16'h20,
        16'h24,
        16'h28,
        16'h2C,
        16'h30,
        16'h34,
        16'h38,
        16'h3C
    };
    logic [APB_DATA_W-1:0] tenant_resets[$] = '{
        32'h0,
        32'h0,
        32'd64,
        32'd1024,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0
    };
    logic [APB_DATA_W-1:0] tenant_masks[$] = '{
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFF,
        32'h7FFF,
        32'h7F_FFFF,
        32'h7F_FFFF,
        32'hFFFF,
        32'hFFFF,
        32'hFFFF,
        32'hFFFF
    };

    // Reset values, read before the link comes up
    env.apply_reset(8);
    foreach (global_regs[i]) begin
      env.apb.expect_reg(global_regs[i], global_resets[i], $sformatf(
                         "tiering register %h at reset", global_regs[i]));
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      foreach (tenant_regs[i]) begin
        env.apb.expect_reg(REG_TENANT_BASE + TENANT_STRIDE * t + tenant_regs[i], tenant_resets[i],
                           $sformatf("tenant %0d register +%h at reset", t, tenant_regs[i]));
      end
    end
    env.set_frames(RESET_FRAME_FIRST, 256);
    env.wait_traffic(5000);

    // A rebuild over a zeroed frame table finds every usable frame free
    env.wait_rebuild();
    env.apb.expect_reg(REG_ALLOC_STATUS, (32'h1 << ALLOC_REBUILD_DONE) | 32'd256,
                       "ALLOC_STATUS after the rebuild of 256 frames");
    env.apb.write(REG_ALLOC_STATUS, $urandom);
    env.apb.expect_reg(REG_ALLOC_STATUS, (32'h1 << ALLOC_REBUILD_DONE) | 32'd256,
                       "ALLOC_STATUS after a write");

    // A flip command without START starts nothing
    env.apb.write(REG_FLIP_CMD, 32'h2);
    env.cycles(20);
    env.apb.expect_reg(REG_FLIP_STATUS, 32'h0, "FLIP_STATUS after FLIP_CMD without START");

    // Field masks, restoring each value; read-only registers ignore the write
    foreach (global_regs[i]) begin
      logic [APB_DATA_W-1:0] old;
      logic [APB_DATA_W-1:0] value = $urandom;
      // The free-frame count moves while the allocator rebuilds
      if (global_regs[i] == REG_ALLOC_STATUS) continue;
      env.apb.read(global_regs[i], old);
      env.apb.write(global_regs[i], value);
      env.apb.expect_reg(global_regs[i], global_masks[i] == 0 ? old : value & global_masks[i],
                         $sformatf("tiering register %h after writing %h", global_regs[i], value));
      env.apb.write(global_regs[i], old);
    end
    // A FRAME_MIN above the 256 usable frames breaks the configuration limits
    // and is refused
    for (int t = 0; t < NUM_TENANTS; t += 3) begin
      foreach (tenant_regs[i]) begin
        logic [APB_ADDR_W-1:0] addr = REG_TENANT_BASE + TENANT_STRIDE * t + tenant_regs[i];
        logic [APB_DATA_W-1:0] value = $urandom;
        logic [APB_DATA_W-1:0] unused;
        bit slverr;
        bit refused = (tenant_regs[i] == 16'h2C) && ((value & 32'h7F_FFFF) > 32'd256);
        env.apb.access(1, addr, value, unused, slverr);
        tb_log::check(slverr == refused, $sformatf(
                      "write of %h to tenant register %h answered PSLVERR %0d", value, addr,
                      slverr));
        env.apb.expect_reg(addr, refused ? tenant_resets[i] : value & tenant_masks[i], $sformatf(
                           "tenant register %h after writing %h", addr, value));
        env.apb.write(addr, tenant_resets[i]);
        refusals += int'(refused);
      end
    end
    expect_refusals(refusals);
    env.apb.expect_reg(REG_FLIP_STATUS, 32'h0, "FLIP_STATUS with no flip started");
  endtask

  task rand_coherence();
    string set_kind = "small";
    int unsigned run_cycles = 6000;
    if (!$value$plusargs("SET=%s", set_kind)) set_kind = "small";
    if (!$value$plusargs("CYCLES=%d", run_cycles)) run_cycles = 6000;
    if (set_kind == "large") env.dev_set.make_large(4096, 256);
    else env.dev_set.make_small(16);
    env.host_set.lines = env.dev_set.lines;
    if ($test$plusargs("STARVE")) begin
      env.host.initial_credits  = '{1, 1, 1};
      env.host.credit_delay_max = 40;
    end
    if ($test$plusargs("DECERR")) foreach (env.dev[p]) env.dev[p].decerr_percent = 3;
    env.start();
    env.random_traffic(1);
    env.cycles(run_cycles);
    env.drain();
    env.sweep(env.dev_set.lines);
    $display("rand_coherence: %0d checks, %0d host grants, %0d snoops, %0d host requests",
             tb_log::checks, env.host.grants, env.host.snoops, env.host.requests);
    tb_log::check(env.host.grants > 0, "no host grant in the whole run");
    foreach (env.dev[p]) begin
      tb_log::check(env.dev[p].bursts_done > 50, $sformatf(
                    "port %0d finished only %0d bursts", p, env.dev[p].bursts_done));
    end
    if (set_kind == "small") require_cover("snoop_inv");
  endtask

  // A DirtyEvict meets a snoop caused by a device read or write
  task snoop_dirty_evict();
    env.start();
    directed_mode();
    for (int round = 0; round < 26; round++) begin
      int offset = round % 13 - 6;
      bit by_write = round >= 13;
      line_t line = fresh_line();
      tb_host_req evict;
      tb_axi_txn txn;
      host_take(line, HREQ_RDOWN);
      env.host.store(line, random_line(), chance(50) ? '1 : random_mask(), env.now);
      fork
        begin
          if (offset > 0) env.cycles(offset);
          evict = env.host.request(HREQ_DIRTYEVICT, line, 0, '0, '0, 0);
        end
        begin
          if (offset < 0) env.cycles(-offset);
          if (by_write) txn = env.dev[round%4].write_line(line, random_line(), random_mask(), 2, 0);
          else txn = env.dev[round%4].read_line(line, 2, 0);
        end
      join
      env.wait_req(evict);
      env.wait_txn(txn);
      check_line(line, (round + 1) % 4);
      host_check_line(line);
    end
    require_cover("cross_snoop_dirty_evict");
    expect_no_faults();
  endtask

  // A CleanEvict meets a back-invalidate from a device write
  task snoop_clean_evict();
    env.start();
    directed_mode();
    for (int round = 0; round < 26; round++) begin
      int offset = round % 13 - 6;
      line_t line = fresh_line();
      tb_host_req evict;
      tb_axi_txn txn;
      host_take(line, round < 13 ? HREQ_RDOWN : HREQ_RDSHARED);
      fork
        begin
          if (offset > 0) env.cycles(offset);
          evict = env.host.request(HREQ_CLEANEVICT, line, 0, '0, '0, 0);
        end
        begin
          if (offset < 0) env.cycles(-offset);
          txn = env.dev[round%4].write_line(line, random_line(), random_mask(), 2, 0);
        end
      join
      env.wait_req(evict);
      env.wait_txn(txn);
      check_line(line, (round + 1) % 4);
      host_check_line(line);
    end
    require_cover("cross_snoop_clean_evict");
    expect_no_faults();
  endtask

  // A RdOwn from S meets a back-invalidate from a device write
  task snoop_rdown_shared();
    env.start();
    directed_mode();
    for (int round = 0; round < 26; round++) begin
      int offset = round % 13 - 6;
      line_t line = fresh_line();
      tb_host_req upgrade;
      tb_axi_txn txn;
      host_take(line, HREQ_RDSHARED);
      fork
        begin
          if (offset > 0) env.cycles(offset);
          upgrade = env.host.request(HREQ_RDOWN, line, 0, '0, '0, pick(4));
        end
        begin
          if (offset < 0) env.cycles(-offset);
          txn = env.dev[round%4].write_line(line, random_line(), random_mask(), 2, 0);
        end
      join
      env.wait_req(upgrade);
      env.wait_txn(txn);
      if (env.host.state_of(line) == HOST_E) begin
        env.host.store(line, random_line(), random_mask(), env.now);
      end
      check_line(line, (round + 1) % 4);
      host_check_line(line);
    end
    require_cover("cross_snoop_rdown_from_s");
    expect_no_faults();
  endtask

  // A full snoop-filter set evicts a victim while the host writes victims back
  task sf_evict_cross();
    int unsigned evicting_rounds = 0;
    env.start();
    directed_mode();
    for (int round = 0; round < 12; round++) begin
      logic [BANK_W-1:0] bank = BANK_W'(pick(NUM_BANKS));
      logic [BANK_SET_W-1:0] set = BANK_SET_W'(pick(BANK_SETS));
      bit used_tags[longint unsigned];
      line_t lines[$];
      tb_host_req reqs[$];
      tb_host_req extra;
      int unsigned snoops_before = env.host.snoops;
      while (lines.size() < SF_WAYS + 1) begin
        logic [BANK_TAG_W-1:0] tag = BANK_TAG_W'($urandom);
        line_t line = line_of(bank, set, tag);
        if (used_tags.exists(tag) || used_lines.exists(line)) continue;
        used_tags[tag]   = 1;
        used_lines[line] = 1;
        lines.push_back(line);
      end
      for (int i = 0; i < SF_WAYS; i++)
      reqs.push_back(env.host.request(HREQ_RDOWN, lines[i], 0, '0, '0, 0));
      foreach (reqs[i]) env.wait_req(reqs[i]);
      reqs.delete();
      for (int i = 0; i < SF_WAYS; i++)
      env.host.store(lines[i], random_line(), random_mask(), env.now);

      // Half the owners write back just after the 17th read, so that the set is still full
      fork
        begin
          extra = env.host.request(round % 2 == 0 ? HREQ_RDSHARED : HREQ_RDOWN, lines[SF_WAYS], 0,
                                   '0, '0, 0);
        end
        begin
          env.cycles(round % 4);
          for (int i = 0; i < SF_WAYS; i += 2) begin
            reqs.push_back(env.host.request(HREQ_DIRTYEVICT, lines[(i+round)%SF_WAYS], 0, '0, '0, 0
                           ));
            env.cycles(1 + pick(2));
          end
        end
      join
      env.wait_req(extra);
      foreach (reqs[i]) env.wait_req(reqs[i]);
      if (env.host.snoops > snoops_before) evicting_rounds++;
      foreach (lines[i]) check_line(lines[i], i % 4);
      foreach (lines[i]) begin
        if (env.host.state_of(lines[i]) == HOST_M) begin
          tb_host_req back = env.host.request(HREQ_DIRTYEVICT, lines[i], 0, '0, '0, 0);
          env.wait_req(back);
        end else if (env.host.state_of(lines[i]) != HOST_I) begin
          env.host.drop(lines[i]);
        end
      end
      foreach (lines[i]) host_check_line(lines[i]);
    end
    $display("sf_evict_cross: %0d snoops, %0d crossings with a DirtyEvict, %0d rounds evicted",
             env.host.snoops, tb_log::seen("cross_snoop_dirty_evict"), evicting_rounds);
    // A write-back that lands before the 17th read frees a way, so not every round must evict
    tb_log::check(evicting_rounds > 0, "no round's 17th host read sent a back-invalidate");
    require_cover("cross_snoop_dirty_evict");
    expect_no_faults();
  endtask

  // Host requests arrive while a device miss on the line waits for memory
  task host_vs_device_miss();
    env.set_memory_latency(100, 100, 100, 1);
    env.start();
    directed_mode();
    for (int round = 0; round < 36; round++) begin
      int offset = 3 * (round % 12);
      akm_hreq_e op = round < 12 ? HREQ_RDSHARED : (round < 24 ? HREQ_RDOWN : HREQ_WRLINE);
      line_t line = fresh_line();
      tb_axi_txn txn;
      tb_host_req req;
      env.preload(line, random_line());
      if (round % 2 == 0) txn = env.dev[round%4].read_line(line, 3, 0);
      else txn = env.dev[round%4].write_line(line, random_line(), random_mask(), 3, 0);
      env.cycles(offset);
      req = env.host.request(op, line, 0, random_line(), random_mask(), pick(3));
      env.wait_txn(txn);
      env.wait_req(req);
      if (env.host.state_of(line) == HOST_E)
        env.host.store(line, random_line(), random_mask(), env.now);
      check_line(line, (round + 1) % 4);
      host_check_line(line);
    end
    expect_no_faults();
  endtask

  // WrLine with a partial mask over a line the bank holds dirty
  task host_wrline_partial();
    env.start();
    directed_mode();
    for (int round = 0; round < 12; round++) begin
      line_t line = fresh_line();
      tb_axi_txn txn;
      tb_host_req req;
      line_mask_t mask = random_mask();
      env.preload(line, random_line());
      txn = env.dev[round%4].write_line(line, random_line(), round % 3 == 0 ? random_mask() : '1, 1,
                                        0);
      env.wait_txn(txn);
      if (round % 2 == 1) host_take(line, HREQ_RDSHARED);
      req = env.host.request(HREQ_WRLINE, line, 0, random_line(), mask, 0);
      env.wait_req(req);
      check_line(line, (round + 1) % 4);
      check_written_back(line);
      check_line(line, (round + 2) % 4);
    end
    expect_no_faults();
  endtask

  // RdOwn over a dirty bank line, silent drop, device read back
  task host_rdown_dirty();
    env.start();
    directed_mode();
    for (int round = 0; round < 12; round++) begin
      line_t line = fresh_line();
      tb_axi_txn txn;
      env.preload(line, random_line());
      txn = env.dev[round%4].write_line(line, random_line(), round % 2 == 0 ? '1 : random_mask(), 1,
                                        0);
      env.wait_txn(txn);
      host_take(line, HREQ_RDOWN);
      tb_log::check(env.host.state_of(line) == HOST_E, $sformatf(
                    "line %h not exclusive after GO_E", line));
      env.host.drop(line);
      check_line(line, (round + 1) % 4);
      check_written_back(line);
    end
    expect_no_faults();
  endtask

  // Two writes with one ID to a line held for its GoAck must land in order
  task same_id_goack();
    env.start();
    directed_mode();
    for (int round = 0; round < 60; round++) begin
      int unsigned delay = 2 * (round % 10);
      int unsigned offset = round / 10;
      line_t line = fresh_line();
      tb_host_req req;
      tb_axi_txn first;
      tb_axi_txn second;
      int waited = 0;
      req = env.host.request(HREQ_RDOWN, line, 0, '0, '0, delay);
      while (!req.got_go && !req.complete && waited < 5000) begin
        env.cycles(1);
        waited++;
      end
      env.cycles(offset);
      first = env.dev[0].write_line(line, random_line(), '1, 5, 0);
      second =
          env.dev[0].write_line(line, random_line(), round % 3 == 0 ? random_mask() : '1, 5, 0);
      env.wait_req(req);
      env.wait_txn(first);
      env.wait_txn(second);
      tb_log::check(first.finish <= second.finish, "B responses of one ID out of order");
      check_line(line, 1 + round % 3);
    end
    expect_no_faults();
  endtask

  // Device-biased pages from remap entries written by the test. Host traffic reaches them too,
  // so each page flips to host bias the first time the host asks for one of its lines.
  task dev_bias();
    longint unsigned pages[$];
    line_t bias_lines[$];
    tb_addr_set host_only = new();
    tb_fault_t others[$];
    int unsigned hbm_pages = 0;
    int unsigned run_cycles;
    int unsigned elapsed = 0;
    for (int i = 0; i < 6; i++) begin
      line_t line = fresh_line();
      longint unsigned page = page_of(line);
      // HBM pages are placed with their frame table entry, which a flip's table write is checked
      // against
      if (i % 2 == 0) begin
        env.ctx.tiers.place_page(page, RESET_FRAME_FIRST + 64 * i + pick(64), 0, 1, env.ctx.ddr);
        hbm_pages++;
      end else begin
        env.ctx.hbm.poke_word((longint'(RESET_REMAP_BASE) << PAGE_OFFSET_W) + 4 * page,
                              32'h0080_0000);
      end
      env.ctx.bias.set_bias(page, 1);
      pages.push_back(page);
    end
    foreach (pages[i]) begin
      for (int j = 0; j < LINES_PER_PAGE; j++) begin
        line_t line = line_t'(pages[i] * LINES_PER_PAGE + j);
        env.preload(line, random_line());
        bias_lines.push_back(line);
      end
    end
    host_only.make_small(16);
    env.host_set.lines = host_only.lines;
    foreach (bias_lines[i]) if (i % 32 == 5) env.host_set.lines.push_back(bias_lines[i]);
    foreach (bias_lines[i]) if (i % 4 == 0) env.dev_set.lines.push_back(bias_lines[i]);
    foreach (host_only.lines[i]) env.dev_set.lines.push_back(host_only.lines[i]);
    if (!$value$plusargs("CYCLES=%d", run_cycles)) run_cycles = 6000;
    env.start();
    env.random_traffic(1);

    // The fault queue is read as the run goes, so that HOST_BIAS faults never overflow it
    while (elapsed < run_cycles) begin
      env.cycles(100);
      elapsed += 100;
      collect_bias_faults(others);
    end
    env.drain();
    collect_bias_faults(others);
    env.sweep(bias_lines);
    env.sweep(host_only.lines);
    require_cover("snoop_inv");
    require_cover("flip_host_request_device_page");
    require_cover("flip_to_host_commit");

    // Every page keeps its frame and has the bias the model gives it
    foreach (pages[i]) begin
      logic [31:0] entry = env.ctx.hbm.peek_word(
          (longint'(RESET_REMAP_BASE) << PAGE_OFFSET_W) + 4 * pages[i]
      );
      tb_log::check(entry[23] == env.ctx.bias.device_biased(pages[i]), $sformatf(
                    "page %h remap entry %h, model has it %s-biased", pages[i], entry,
                    bias_name(env.ctx.bias.device_biased(pages[i]))));
    end

    // HBM pages must be served from their frames and never from DDR. Line 0 is flushed and read
    // again first, because a line that a full write allocated may never have left the bank.
    foreach (pages[i]) begin
      logic [31:0] entry = env.ctx.hbm.peek_word(
          (longint'(RESET_REMAP_BASE) << PAGE_OFFSET_W) + 4 * pages[i]
      );
      if (!entry[22]) continue;
      env.flush(line_t'(pages[i] * LINES_PER_PAGE), line_t'(pages[i] * LINES_PER_PAGE), 0);
      check_line(line_t'(pages[i] * LINES_PER_PAGE));
      for (int j = 0; j < LINES_PER_PAGE; j++) begin
        line_t line = line_t'(pages[i] * LINES_PER_PAGE + j);
        longint unsigned frame_line = {entry[FRAME_W-1:0], 6'(j)};
        tb_log::check(!env.ctx.ddr.reads_of.exists(line) && !env.ctx.ddr.writes_of.exists(line),
                      $sformatf("line %h of an HBM page was accessed in DDR", line));
        if (j == 0) begin
          tb_log::check(env.ctx.hbm.reads_of.exists(frame_line), $sformatf(
                        "frame line %h of page %h never read (written %0d times)", frame_line,
                        pages[i], env.ctx.hbm.writes_of.exists(frame_line) ?
                        env.ctx.hbm.writes_of[frame_line] : 0));
        end
      end
    end
    // Traffic has stopped, so the queue must now stay empty
    collect_bias_faults(others, 1);
    check_bias_faults_seen("dev_bias");
    foreach (others[i]) begin
      tb_log::error($sformatf("unexpected fault %s source %0d line %h", others[i].kind.name(),
                              others[i].source, others[i].line));
    end
  endtask

  // Reset in mid-traffic, then accesses from the first cycle traffic is enabled
  task reset_mid_traffic();
    env.ctx.model.track_history = 1;
    env.dev_set.make_large(256, 8);
    env.host_set.lines = env.dev_set.lines;
    env.start();
    for (int round = 0; round < 4; round++) begin
      cycle_t enable_edge;
      env.random_traffic(1);
      env.cycles(1500 + pick(1500));
      foreach (env.dev[p]) env.dev[p].valid_percent = 100;
      env.sys.rst_n <= 1'b0;
      env.cycles(2 + pick(20));
      foreach (env.dev[p]) env.dev[p].first_ar_accept = NEVER;
      env.sys.rst_n <= 1'b1;
      env.wait_traffic(5000);
      enable_edge = env.ctx.ready_edge[0] > env.ctx.ready_edge[1] ? env.ctx.ready_edge[0] :
                    env.ctx.ready_edge[1];
      env.cycles(20);
      foreach (env.dev[p]) begin
        tb_log::check(
            env.dev[p].first_ar_accept != NEVER && env.dev[p].first_ar_accept <= enable_edge + 3,
            $sformatf(
            "round %0d port %0d: first AR taken at %0d, traffic enabled at %0d",
            round,
            p,
            env.dev[p].first_ar_accept,
            enable_edge
            ));
        env.dev[p].valid_percent = 80;
      end
    end
    env.cycles(2000);
    env.drain();
    env.sweep(env.dev_set.lines);
  endtask

  // Nothing is accepted until both host ports are ready
  task reset_host_handshake();
    logic [APB_DATA_W-1:0] status;
    tb_host_req reqs[$];
    env.dev_set.make_small(16);
    env.host_set.lines = env.dev_set.lines;
    env.host.port_ready_delay = '{300, 2500};
    directed_mode();
    env.apply_reset(8);
    foreach (env.dev[p]) env.dev[p].enabled = 1;
    foreach (env.dev_set.lines[i]) begin
      if (i < 4)
        reqs.push_back(env.host.request(HREQ_RDSHARED, env.dev_set.lines[i], 0, '0, '0, 0));
    end
    env.cycles(1500);
    env.apb.read(REG_STATUS, status);
    tb_log::check(status[3:0] == 4'b0011, $sformatf("STATUS %h with one host port ready", status));
    foreach (env.dev[p]) begin
      tb_log::check(env.dev[p].bursts_done == 0 && env.dev[p].first_ar_accept == NEVER, $sformatf(
                    "port %0d moved traffic before both host ports were ready", p));
    end
    env.wait_traffic(5000);
    env.apb.read(REG_STATUS, status);
    tb_log::check(status[3:0] == 4'b1111, $sformatf("STATUS %h after start-up", status));
    foreach (reqs[i]) env.wait_req(reqs[i]);
    env.host.enabled = 1;
    env.cycles(3000);
    env.drain();
    env.sweep(env.dev_set.lines);
  endtask

  // Memory errors on fills, write-backs and table walks
  task mem_errors();
    line_t read_line = fresh_line();
    line_t host_line = fresh_line();
    line_t partial_line = fresh_line();
    line_t wb_line = fresh_line();
    line_t walk_line = fresh_line();
    longint unsigned table_line = ((longint'(RESET_REMAP_BASE) << PAGE_OFFSET_W)
                                   + 4 * longint'(page_of(
        walk_line
    ))) >> LINE_OFFSET_W;
    tb_axi_txn txn;
    tb_host_req req;
    tb_fault_t faults[$];
    logic [APB_DATA_W-1:0] status;
    bit seen_wb = 0;
    bit seen_walk = 0;
    env.ctx.ddr.read_error[read_line] = 1;
    env.ctx.ddr.read_error[host_line] = 1;
    env.ctx.ddr.read_error[partial_line] = 1;
    env.ctx.ddr.write_error[wb_line] = 1;
    env.ctx.hbm.read_error[table_line] = 1;
    env.ctx.fail_lines[read_line] = 1;
    env.ctx.fail_lines[host_line] = 1;
    env.ctx.fail_lines[partial_line] = 1;
    env.ctx.fail_pages[page_of(walk_line)] = 1;
    env.start();
    directed_mode();

    txn = env.dev[0].read_line(read_line, 1, 3);
    env.wait_txn(txn);
    tb_log::check(txn.resp.size() == 1 && txn.resp[0] == AXI_RESP_SLVERR,
                  "device read with a fill error did not get SLVERR");
    req = env.host.request(HREQ_RDSHARED, host_line, 4, '0, '0, 0);
    env.wait_req(req);
    tb_log::check(req.got_err, "host read with a fill error did not get GO_ERR");
    txn = env.dev[1].write_line(partial_line, random_line(), 64'hFF, 1, 3);
    env.wait_txn(txn);
    tb_log::check(txn.resp.size() == 1 && txn.resp[0] == AXI_RESP_SLVERR,
                  "partial write with a fill error did not get SLVERR");
    txn = env.dev[2].write_line(wb_line, random_line(), '1, 1, 3);
    env.wait_txn(txn);
    env.flush(wb_line, wb_line, 0);
    env.ctx.model.mark_unchecked(wb_line);
    txn = env.dev[3].read_line(walk_line, 1, 3);
    env.wait_txn(txn);
    tb_log::check(txn.resp.size() == 1 && txn.resp[0] == AXI_RESP_SLVERR,
                  "device read with a walk error did not get SLVERR");

    env.apb.read(REG_INT_STATUS, status);
    tb_log::check(status[INT_FAULT], "INT_STATUS.FAULT clear with faults queued");
    env.apb.write(REG_INT_ENABLE, 32'h1);
    env.cycles(2);
    tb_log::check(env.sys.irq === 1'b1, "irq low with FAULT set and enabled");
    env.read_faults(faults);
    foreach (faults[i]) begin
      case (faults[i].kind)
        FLT_WB_ERR: begin
          tb_log::check(faults[i].line == wb_line && faults[i].source == 4 + bank_of(wb_line),
                        $sformatf(
                        "WB_ERR fault line %h source %0d", faults[i].line, faults[i].source));
          seen_wb = 1;
        end
        FLT_WALK_ERR: begin
          tb_log::check(page_of(faults[i].line) == page_of(walk_line) && faults[i].source == 13,
                        $sformatf(
                        "WALK_ERR fault line %h source %0d", faults[i].line, faults[i].source));
          seen_walk = 1;
        end
        FLT_FILL_ERR: begin
          tb_log::check(
              (faults[i].line == read_line || faults[i].line == host_line
                         || faults[i].line == partial_line || faults[i].line == walk_line)
                        && faults[i].source == 4 + bank_of(
              faults[i].line), $sformatf(
              "FILL_ERR fault line %h source %0d", faults[i].line, faults[i].source));
        end
        default: tb_log::error($sformatf("unexpected fault %s", faults[i].kind.name()));
      endcase
    end
    tb_log::check(seen_wb, "no WB_ERR fault for the failed write-back");
    tb_log::check(seen_walk, "no WALK_ERR fault for the failed table walk");
    tb_log::check(faults.size() == 6, $sformatf(
                  "%0d faults, want 6 (four fills, one write-back, one walk)", faults.size()));
    env.cycles(2);
    tb_log::check(env.sys.irq === 1'b0, "irq high with the fault queue empty");
    env.apb.write(REG_INT_ENABLE, 32'h0);
  endtask

  // Addresses past 256 GiB and the fault queue overflow
  task decerr();
    tb_axi_txn txns[$];
    tb_fault_t faults[$];
    logic [APB_DATA_W-1:0] status;
    int unsigned per_source[int];
    env.start();
    directed_mode();
    foreach (env.dev[p]) begin
      line_t line = fresh_line();
      logic [AXI_ADDR_W-1:0] addr = {2'b01, line[LINE_ADDR_W-1:LINE_IN_PAGE_W], 12'd0};
      line_data_t data[$];
      line_mask_t strb[$];
      for (int i = 0; i < 4; i++) begin
        data.push_back(random_line());
        strb.push_back('1);
      end
      txns.push_back(env.dev[p].read(addr, 3, 6, AXI_BURST_INCR, 2, 1));
      txns.push_back(env.dev[p].write(addr + 64'h100, 3, 6, AXI_BURST_INCR, 2, 1, data, strb));
    end
    foreach (txns[i]) env.wait_txn(txns[i]);
    env.cycles(100);
    env.read_faults(faults);
    tb_log::check(faults.size() == 2 * NUM_DEV_PORTS, $sformatf(
                  "%0d DECERR faults, want %0d", faults.size(), 2 * NUM_DEV_PORTS));
    foreach (faults[i]) begin
      tb_log::check(faults[i].kind == FLT_DECERR && faults[i].source < NUM_DEV_PORTS, $sformatf(
                    "fault %s source %0d", faults[i].kind.name(), faults[i].source));
      per_source[faults[i].source]++;
    end
    foreach (per_source[s])
      tb_log::check(per_source[s] == 2, $sformatf("source %0d logged %0d", s, per_source[s]));

    // Eighteen more bursts overflow the queue
    txns.delete();
    for (int i = 0; i < FAULT_DEPTH + 2; i++) begin
      txns.push_back(env.dev[i%NUM_DEV_PORTS].read({2'b10, 38'(64 * i)}, 0, 6, AXI_BURST_INCR, 3, 0
                     ));
    end
    foreach (txns[i]) env.wait_txn(txns[i]);
    env.cycles(100);
    env.apb.expect_reg(REG_FAULT_COUNT, FAULT_DEPTH, "FAULT_COUNT when full");
    env.apb.read(REG_INT_STATUS, status);
    tb_log::check(status[INT_FAULT_OVERFLOW] && status[INT_FAULT], $sformatf(
                  "INT_STATUS %h after overflow", status));
    env.apb.write(REG_INT_STATUS, 32'h1 << INT_FAULT_OVERFLOW);
    env.read_faults(faults);
    env.apb.expect_reg(REG_INT_STATUS, 32'h0, "INT_STATUS after clearing");
  endtask

  // All-hit single-line reads on four ports
  task throughput();
    tb_addr_set working = new();
    int unsigned count_before[NUM_DEV_PORTS];
    int unsigned total = 0;
    real rate;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int set = 0; set < BANK_SETS; set++) begin
        for (int tag = 0; tag < 4; tag++) begin
          working.lines.push_back(line_of(
                                  BANK_W'(bank), BANK_SET_W'(set), BANK_TAG_W'(tag * 977 + 5)));
        end
      end
    end
    foreach (working.lines[i]) env.preload(working.lines[i], random_line());
    env.start();
    directed_mode();
    env.sweep(working.lines);
    foreach (env.dev[p]) begin
      env.dev[p].addr_set = working;
      env.dev[p].single_lines = 1;
      env.dev[p].read_percent = 100;
      env.dev[p].write_percent = 0;
      env.dev[p].max_reads = 64;
      env.dev[p].id_count = 64;
      env.dev[p].enabled = 1;
    end
    env.cycles(500);
    foreach (env.dev[p]) count_before[p] = env.dev[p].read_beats;
    env.cycles(20000);
    foreach (env.dev[p]) total += env.dev[p].read_beats - count_before[p];
    rate = real'(total) / 20000.0;
    $display("throughput lines_per_cycle=%0.3f", rate);
    tb_log::check(rate >= 3.6, $sformatf("throughput %0.3f lines per cycle is below 3.6", rate));
    env.drain();
  endtask

  // Range flush and invalidate while traffic runs
  task flush_under_traffic();
    line_t low;
    line_t high;
    line_t quiet[$];
    bit busy_line[line_t];
    tb_axi_txn txns[$];
    env.ctx.model.track_history = 1;
    low = fresh_line() & ~line_t'(255);
    high = low + 255;
    for (int i = 0; i < 16; i++) env.dev_set.lines.push_back(low + line_t'(pick(256)));
    for (int i = 0; i < 16; i++) env.dev_set.lines.push_back(fresh_line());
    foreach (env.dev_set.lines[i]) busy_line[env.dev_set.lines[i]] = 1;
    env.host_set.lines = env.dev_set.lines;
    foreach (env.dev[p]) env.dev[p].single_lines = 1;
    for (line_t line = low; line <= high && quiet.size() < 64; line += 3) begin
      if (!busy_line.exists(
              line
          ) && !busy_line.exists(
              line - 1
          ) && !busy_line.exists(
              line + 1
          )) begin
        quiet.push_back(line);
      end
    end
    env.start();
    env.random_traffic(1);
    env.cycles(2000);

    for (int pass = 0; pass < 3; pass++) begin
      // Quiet lines get new data, then a flush under traffic must reach memory
      foreach (quiet[i]) begin
        txns.push_back(env.dev[i%4].write_line(
                       quiet[i], random_line(), chance(50) ? '1 : random_mask(), 9, 0));
      end
      foreach (txns[i]) env.wait_txn(txns[i]);
      txns.delete();
      if (pass == 2) env.flush(0, '1, 0, 200000);
      else env.flush(low, high, 0);
      foreach (quiet[i]) begin
        line_data_t want;
        tb_log::check(env.ctx.model.settled_value(quiet[i], want) && env.ctx.ddr.peek(quiet[i]
                      ) == want, $sformatf(
                      "pass %0d: quiet line %h not in memory after the flush", pass, quiet[i]));
      end

      // Invalidate drops dirty traffic lines in the range, so they may go back to older data
      if (pass == 1) begin
        foreach (env.dev_set.lines[i]) begin
          if (env.dev_set.lines[i] >= low && env.dev_set.lines[i] <= high) begin
            env.ctx.model.doubt(env.dev_set.lines[i]);
          end
        end
        env.flush(low, high, 1);
        foreach (env.dev_set.lines[i]) begin
          if (env.dev_set.lines[i] >= low && env.dev_set.lines[i] <= high) begin
            env.ctx.model.end_doubt(env.dev_set.lines[i]);
          end
        end
      end
      env.cycles(1000);
    end
    env.drain();
    env.sweep(quiet);
    env.sweep(env.dev_set.lines);
  endtask

  // Reference model alone: a write in flight when an invalidate of its line ends may land after
  // a later write, or may have been dropped with the line
  task model_invalidate_in_flight();
    tb_ref_model model = new();
    line_t line = 'h100;
    line_data_t old_value = random_line();
    line_data_t slow_value = random_line();
    line_data_t host_value = random_line();
    line_data_t part_value = random_line();
    line_data_t never_value = ~slow_value;
    line_mask_t low_half = {{(LINE_BYTES / 2) {1'b0}}, {(LINE_BYTES / 2) {1'b1}}};
    line_data_t low_bytes = {{(DATA_W / 2) {1'b0}}, {(DATA_W / 2) {1'b1}}};
    tb_write_rec slow;
    tb_write_rec host;
    tb_write_rec part;
    tb_read_rec read;
    string why;
    model.track_history = 1;

    // Slow device write, then a host write that completes first
    model.preload(line, old_value);
    model.doubt(line);
    slow = model.write_begin(line, '1, slow_value, 10, 1, 1, -1, 0);
    model.end_doubt(line);
    host = model.write_begin(line, '1, host_value, 14, -1, 0, -1, 0);
    model.write_end(host, 20);
    model.write_end(slow, 22);
    read = model.read_begin(line, 30);
    tb_log::check(model.read_matches(read, slow_value, why), {
                  "slow write landing last is refused: ", why});
    tb_log::check(model.read_matches(read, host_value, why), {
                  "host write landing last is refused: ", why});
    tb_log::check(!model.read_matches(read, old_value, why),
                  "line before the completed host write is accepted");
    tb_log::check(!model.read_matches(read, never_value, why), "value never written is accepted");
    void'(model.read_end(read, 31, slow_value, 0, ""));

    // A partial write after both keeps the slow write below it
    part = model.write_begin(line, low_half, part_value, 40, 2, 1, -1, 0);
    model.write_end(part, 44);
    read = model.read_begin(line, 50);
    tb_log::check(model.read_matches(read, (part_value & low_bytes) | (slow_value & ~low_bytes), why),
                  {"partial write over the slow write is refused: ", why});
    tb_log::check(!model.read_matches(read, (part_value & low_bytes) | (old_value & ~low_bytes), why),
                  "partial write over the old line is accepted");
    void'(model.read_end(read, 51, part_value, 0, ""));

    // The slow write may also have been dropped with the line
    line = 'h200;
    model.preload(line, old_value);
    model.doubt(line);
    slow = model.write_begin(line, '1, slow_value, 60, 1, 2, -1, 0);
    model.end_doubt(line);
    model.write_end(slow, 64);
    read = model.read_begin(line, 70);
    tb_log::check(model.read_matches(read, old_value, why), {
                  "dropped slow write is refused: ", why});
    tb_log::check(model.read_matches(read, slow_value, why), {
                  "landed slow write is refused: ", why});
    tb_log::check(!model.read_matches(read, never_value, why), "value never written is accepted");
    void'(model.read_end(read, 71, old_value, 0, ""));
  endtask
endclass
