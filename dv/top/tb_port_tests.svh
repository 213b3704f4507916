// Register map sweep and resets on host-link traffic

typedef enum int {
  ACCESS_NONE,
  ACCESS_RW,
  ACCESS_RO,
  ACCESS_W1C,
  ACCESS_WO
} tb_access_e;

localparam int unsigned GLOBAL_SPACE_END = 'h1000;
localparam int unsigned TENANT_SPACE_END = 'h1400;
localparam int unsigned BEYOND_RANDOM_WORDS = 24;
localparam int unsigned SWEEP_FRAMES = 256;
localparam int unsigned LINK_RESET_LINES = 64;

class tb_port_tests extends tb_migerr_tests;
  // Register values read at the start of the map sweep
  logic [APB_DATA_W-1:0] held[logic [APB_ADDR_W-1:0]];

  function new(tb_env env);
    super.new(env);
  endfunction

  task run_other(string name);
    case (name)
      "apb_map_sweep": apb_map_sweep();
      "reset_link_traffic": reset_link_traffic();
      default: super.run_other(name);
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Register map, typed from the global and per-tenant register tables

  function tb_access_e global_access(int unsigned offset);
    case (offset)
      'h000, 'h004, 'h040, 'h044, 'h048, 'h088, 'h0AC: return ACCESS_RO;
      'h010, 'h014, 'h018, 'h01C, 'h020, 'h034, 'h060, 'h064: return ACCESS_RW;
      'h080, 'h0A0, 'h0A4, 'h0A8, 'h0B0, 'h0B4: return ACCESS_RW;
      'h030: return ACCESS_W1C;
      'h04C, 'h068, 'h084: return ACCESS_WO;
      default: return ACCESS_NONE;
    endcase
  endfunction

  function tb_access_e tenant_access(int unsigned offset);
    case (offset)
      'h00, 'h04, 'h08: return ACCESS_RW;
      'h10, 'h14, 'h18, 'h1C, 'h20, 'h24, 'h28, 'h2C: return ACCESS_RW;
      'h30, 'h34, 'h38, 'h3C: return ACCESS_RW;
      default: return ACCESS_NONE;
    endcase
  endfunction

  function tb_access_e access_of(logic [APB_ADDR_W-1:0] addr);
    if (addr < GLOBAL_SPACE_END) return global_access(addr);
    if (addr < TENANT_SPACE_END) return tenant_access((addr - REG_TENANT_BASE) % TENANT_STRIDE);
    return ACCESS_NONE;
  endfunction

  function bit readable(logic [APB_ADDR_W-1:0] addr);
    tb_access_e access = access_of(addr);
    return access != ACCESS_NONE && access != ACCESS_WO;
  endfunction

  // Words past the tenant registers: the edges, registers with one high address bit added, and
  // random words
  function void beyond_words(ref logic [APB_ADDR_W-1:0] words[$]);
    logic [APB_ADDR_W-1:0] edges[$] = '{
        16'h1400,
        16'h1404,
        16'h143C,
        16'h1440,
        16'h17FC,
        16'h1800,
        16'h2000,
        16'h4000,
        16'h8000,
        16'hFFFC
    };
    bit taken[logic [APB_ADDR_W-1:0]];
    int unsigned wanted;
    words.delete();
    foreach (edges[i]) begin
      words.push_back(edges[i]);
      taken[edges[i]] = 1;
    end
    for (int unsigned offset = 0; offset < GLOBAL_SPACE_END; offset += 4) begin
      logic [APB_ADDR_W-1:0] alias_word;
      if (global_access(offset) == ACCESS_NONE) continue;
      alias_word = APB_ADDR_W'(offset) | (APB_ADDR_W'(1) << (13 + pick(3)));
      if (taken.exists(alias_word)) continue;
      words.push_back(alias_word);
      taken[alias_word] = 1;
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [APB_ADDR_W-1:0] alias_word = env.tenant_reg(
          t, APB_ADDR_W'(4 * pick(16))
      ) | (APB_ADDR_W'(1) << (13 + pick(
          3
      )));
      if (taken.exists(alias_word)) continue;
      words.push_back(alias_word);
      taken[alias_word] = 1;
    end
    wanted = words.size() + BEYOND_RANDOM_WORDS;
    while (words.size() < wanted) begin
      logic [APB_ADDR_W-1:0] word = APB_ADDR_W'(TENANT_SPACE_END + 4 * pick(
          ((1 << APB_ADDR_W) - TENANT_SPACE_END) / 4
      ));
      if (taken.exists(word)) continue;
      words.push_back(word);
      taken[word] = 1;
    end
  endfunction

  function tb_apb_op_t apb_op(bit write, logic [APB_ADDR_W-1:0] addr,
                              logic [APB_DATA_W-1:0] wdata = '0);
    tb_apb_op_t op;
    op.write  = write;
    op.addr   = addr;
    op.wdata  = wdata;
    op.rdata  = '0;
    op.slverr = 0;
    return op;
  endfunction

  // Mapped words answer without PSLVERR and unmapped words with it
  function void check_answers(tb_apb_op_t ops[$], string phase);
    foreach (ops[i]) begin
      bit mapped = access_of(ops[i].addr) != ACCESS_NONE;
      string kind;
      string word;
      // A string ternary pads the shorter word, so the names are chosen here
      if (ops[i].write) kind = "write";
      else kind = "read";
      if (mapped) word = "mapped";
      else word = "unmapped";
      tb_log::check(
          ops[i].slverr == !mapped, $sformatf(
          "%s: %s of %s word %h answered PSLVERR %0d", phase, kind, word, ops[i].addr, ops[i].slverr
          ));
    end
  endfunction

  // A write to a mapped word that changes nothing: the value it holds for a read-write
  // register, the inverse for a read-only one, and zero for the W1C status and the command
  // registers, whose START bits stay clear
  function logic [APB_DATA_W-1:0] harmless_value(logic [APB_ADDR_W-1:0] addr);
    case (access_of(
        addr
    ))
      ACCESS_RW: return held[addr];
      ACCESS_RO: return ~held[addr];
      default:   return '0;
    endcase
  endfunction

  // Reads every readable register in the list and compares it with the value held before
  task expect_unchanged(logic [APB_ADDR_W-1:0] regs[$], string phase);
    tb_apb_op_t ops[$];
    foreach (regs[i]) if (readable(regs[i])) ops.push_back(apb_op(0, regs[i]));
    env.apb.burst(ops);
    check_answers(ops, phase);
    foreach (ops[i]) begin
      tb_log::check(ops[i].rdata == held[ops[i].addr], $sformatf(
                    "%s: register %h reads %h, held %h before",
                    phase,
                    ops[i].addr,
                    ops[i].rdata,
                    held[ops[i].addr]
                    ));
    end
  endtask

  // Every word of the global space and of each tenant's block, and a sample beyond, read and
  // then written. Writes to unmapped words must leave every register of the block as it was.
  task apb_map_sweep();
    logic [APB_ADDR_W-1:0] beyond[$];
    logic [APB_ADDR_W-1:0] every_reg[$];
    tb_apb_op_t ops[$];
    int unsigned unmapped_words = 0;

    // The rebuild of a few frames ends first, so that ALLOC_STATUS holds still
    held.delete();
    env.start_tiered(RESET_FRAME_FIRST, SWEEP_FRAMES);
    beyond_words(beyond);
    for (int unsigned addr = 0; addr < TENANT_SPACE_END; addr += 4) begin
      if (access_of(addr) == ACCESS_NONE) continue;
      every_reg.push_back(addr);
    end

    // Reads
    for (int unsigned addr = 0; addr < TENANT_SPACE_END; addr += 4) ops.push_back(apb_op(0, addr));
    foreach (beyond[i]) ops.push_back(apb_op(0, beyond[i]));
    env.apb.burst(ops);
    check_answers(ops, "read sweep");
    foreach (ops[i]) begin
      if (readable(ops[i].addr)) held[ops[i].addr] = ops[i].rdata;
      else if (access_of(ops[i].addr) == ACCESS_NONE) unmapped_words++;
    end

    // Each tenant block
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [APB_ADDR_W-1:0] block[$];
      ops.delete();
      for (int unsigned offset = 0; offset < TENANT_STRIDE; offset += 4) begin
        logic [APB_ADDR_W-1:0] addr = env.tenant_reg(t, APB_ADDR_W'(offset));
        if (tenant_access(offset) == ACCESS_NONE) begin
          ops.push_back(apb_op(1, addr, $urandom));
        end else begin
          ops.push_back(apb_op(1, addr, harmless_value(addr)));
          block.push_back(addr);
        end
      end
      env.apb.burst(ops);
      check_answers(ops, $sformatf("tenant %0d writes", t));
      expect_unchanged(block, $sformatf("tenant %0d after the writes", t));
    end

    // Global block and the words beyond, then every register again
    ops.delete();
    for (int unsigned addr = 0; addr < GLOBAL_SPACE_END; addr += 4) begin
      if (global_access(addr) == ACCESS_NONE) ops.push_back(apb_op(1, addr, $urandom));
      else ops.push_back(apb_op(1, addr, harmless_value(addr)));
    end
    foreach (beyond[i]) ops.push_back(apb_op(1, beyond[i], $urandom));
    env.apb.burst(ops);
    check_answers(ops, "global writes");
    expect_unchanged(every_reg, "after the global writes");

    // No access here is a refused write, so nothing is logged
    expect_no_faults();
    $display("apb_map_sweep: %0d registers, %0d unmapped words read and written, cycle %0d",
             every_reg.size(), unmapped_words, env.now);
  endtask

  // -------------------------------------------------------------------------
  // Resets on host-link traffic

  // Waits for an edge at which the trigger shows on either host port. A request credit in
  // random traffic counts only at the second edge in a row with one on the port, to aim at a
  // run of credits.
  task wait_link_trigger(string trigger, int unsigned limit, output bit caught);
    bit credit_before[NUM_HOST_PORTS] = '{0, 0};
    caught = 0;
    for (int unsigned waited = 0; waited < limit && !caught; waited++) begin
      @(posedge env.sys.clk);
      foreach (env.host.ports[p]) begin
        virtual tb_host_if vif = env.host.ports[p].vif;
        bit rsp = vif.tx_rsp_valid === 1'b1;
        bit credit = vif.rx_req_credit === 1'b1;
        case (trigger)
          "GO_S": caught |= rsp && vif.tx_rsp_opcode == DRSP_GO_S;
          "GO_E": caught |= rsp && vif.tx_rsp_opcode == DRSP_GO_E;
          "request_credit": caught |= credit && credit_before[p];
          "initial_credit": caught |= credit;
          default: tb_log::error($sformatf("unknown reset trigger '%s'", trigger));
        endcase
        credit_before[p] = credit;
      end
    end
  endtask

  // Partial device writes fill lines of one fresh page into the banks, which also brings the
  // page's translation on chip. The host then asks for 16 of them on each port at once, so that
  // GOs leave back to back, and this returns at the edge that shows the fourth.
  task go_burst(string trigger, ref line_t swept[$], output bit caught);
    akm_hreq_e op = trigger == "GO_S" ? HREQ_RDSHARED : HREQ_RDOWN;
    longint unsigned page = page_of(fresh_line());
    line_t lines[$];
    tb_axi_txn txns[$];
    int unsigned on_port[NUM_HOST_PORTS] = '{0, 0};
    int unsigned gos = 0;
    env.drain();
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      line_t line = line_t'(page * LINES_PER_PAGE + i);
      if (on_port[host_port_of(line)] == HOST_REQ_CREDITS) continue;
      on_port[host_port_of(line)]++;
      lines.push_back(line);
    end
    foreach (lines[i]) begin
      txns.push_back(env.dev[i%NUM_DEV_PORTS].write_line(
                     lines[i], random_line(), random_mask(), AXI_ID_W'(i % 8), 0));
      swept.push_back(lines[i]);
    end
    foreach (txns[i]) env.wait_txn(txns[i], 3000);
    foreach (lines[i])
      void'(env.host.request(op, lines[i], TENANT_W'(pick(NUM_TENANTS)), '0, '0, 0));
    caught = 1;
    while (caught && gos < 4) begin
      wait_link_trigger(trigger, 500, caught);
      gos += int'(caught);
    end
    tb_log::check(gos == 4, $sformatf("%0d of the burst's first four %s seen", gos, trigger));
  endtask

  // Holds reset for a few cycles, then presents a device read on every port and a host read on
  // each host port for the first cycle of traffic enable. When the next reset falls in the run
  // of initial credits, it returns at the edge that shows a later credit of that run.
  task link_restart(string when, bit into_credit_run, line_t lines[$]);
    cycle_t enable_edge;
    tb_host_req reqs[$];
    env.cycles(2 + pick(6));
    env.sys.rst_n <= 1'b1;
    env.cycles(1);
    foreach (env.dev[p]) begin
      env.dev[p].first_ar_accept = NEVER;
      void'(env.dev[p].read_line(lines[pick(lines.size())], 5, AXI_USER_W'(pick(NUM_TENANTS))));
    end
    if (!into_credit_run) begin
      foreach (env.host.ports[p]) begin
        line_t line;
        do line = lines[pick(lines.size())]; while (host_port_of(line) != p);
        reqs.push_back(env.host.request(HREQ_RDSHARED, line, TENANT_W'(pick(NUM_TENANTS)), '0, '0, 0
                       ));
      end
    end
    env.wait_traffic(5000);
    enable_edge = env.ctx.ready_edge[0] > env.ctx.ready_edge[1] ? env.ctx.ready_edge[0] :
                  env.ctx.ready_edge[1];

    // Initial request credits come one per cycle, 16 of them, so a reset after a few more
    // pulses lands on the next one
    if (into_credit_run) begin
      int unsigned pulses = 0;
      int unsigned wanted = 3 + pick(8);
      while (pulses < wanted) begin
        bit caught;
        wait_link_trigger("initial_credit", 40, caught);
        if (!caught) break;
        pulses++;
      end
      tb_log::check(pulses == wanted, $sformatf(
                    "%s: %0d initial request credits seen, waited for %0d", when, pulses, wanted));
    end else begin
      env.cycles(20);
    end

    foreach (env.dev[p]) begin
      tb_log::check(
          env.dev[p].first_ar_accept != NEVER && env.dev[p].first_ar_accept <= enable_edge + 3,
          $sformatf(
          "%s: port %0d first AR taken at %0d, traffic enabled at %0d",
          when,
          p,
          env.dev[p].first_ar_accept,
          enable_edge
          ));
    end
    foreach (reqs[i]) env.wait_req(reqs[i], 3000);
  endtask

  // Resets in the cycle after a GO or a request credit, with host and device traffic; the port
  // checkers judge every output from the cycle in which rst_n falls
  task reset_link_traffic();
    string triggers[$] = '{"GO_S", "initial_credit", "request_credit", "GO_E"};
    line_t lines[$];
    line_t swept[$];
    env.ctx.model.track_history = 1;
    env.dev_set.make_large(LINK_RESET_LINES, 8);
    env.host_set.lines = env.dev_set.lines;
    lines = env.dev_set.lines;
    swept = lines;
    directed_mode();
    env.host.request_percent = 60;
    env.host.max_queue = 8;
    env.host.credit_delay_max = 0;
    env.start();

    foreach (triggers[i]) begin
      bit caught = 1;
      string when = $sformatf("reset %0d after a %s", i, triggers[i]);
      bit next_in_run = i + 1 < triggers.size() && triggers[i+1] == "initial_credit";
      if (triggers[i] != "initial_credit") begin
        env.random_traffic(1);
        env.cycles(200 + pick(200));
        if (triggers[i] == "request_credit") begin
          wait_link_trigger(triggers[i], 2000, caught);
          tb_log::check(caught, $sformatf(
                        "%s: no two request credits in a row within 2,000 cycles", when));
        end else begin
          go_burst(triggers[i], swept, caught);
        end
      end

      // rst_n falls before the next edge
      env.random_traffic(0);
      env.sys.rst_n <= 1'b0;
      $display("reset_link_traffic %0d: %s", env.now, when);
      if (caught) tb_log::count({"link_reset_after_", triggers[i]});
      link_restart(when, next_in_run, lines);
    end

    env.random_traffic(1);
    env.cycles(300);
    env.drain();
    env.sweep(swept);
    foreach (triggers[i]) require_cover({"link_reset_after_", triggers[i]});
    $display("reset_link_traffic: done at cycle %0d", env.now);
  endtask
endclass
