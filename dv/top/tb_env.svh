// The whole environment around akm_top and its common steps

localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h000;
localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h004;
localparam logic [APB_ADDR_W-1:0] REG_REMAP_BASE = 16'h010;
localparam logic [APB_ADDR_W-1:0] REG_FRAME_TABLE_BASE = 16'h014;
localparam logic [APB_ADDR_W-1:0] REG_BITMAP_BASE = 16'h018;
localparam logic [APB_ADDR_W-1:0] REG_FRAME_FIRST = 16'h01C;
localparam logic [APB_ADDR_W-1:0] REG_FRAME_COUNT = 16'h020;
localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 16'h030;
localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 16'h034;
localparam logic [APB_ADDR_W-1:0] REG_FAULT_COUNT = 16'h040;
localparam logic [APB_ADDR_W-1:0] REG_FAULT_INFO = 16'h044;
localparam logic [APB_ADDR_W-1:0] REG_FAULT_LINE = 16'h048;
localparam logic [APB_ADDR_W-1:0] REG_FAULT_POP = 16'h04C;
localparam logic [APB_ADDR_W-1:0] REG_FLUSH_LO = 16'h060;
localparam logic [APB_ADDR_W-1:0] REG_FLUSH_HI = 16'h064;
localparam logic [APB_ADDR_W-1:0] REG_FLUSH_CMD = 16'h068;
localparam logic [APB_ADDR_W-1:0] REG_FLIP_PAGE = 16'h080;
localparam logic [APB_ADDR_W-1:0] REG_FLIP_CMD = 16'h084;
localparam logic [APB_ADDR_W-1:0] REG_FLIP_STATUS = 16'h088;
localparam logic [APB_ADDR_W-1:0] REG_TIER_CTRL = 16'h0A0;
localparam logic [APB_ADDR_W-1:0] REG_EPOCH_CYCLES = 16'h0A4;
localparam logic [APB_ADDR_W-1:0] REG_FREE_WATERMARK = 16'h0A8;
localparam logic [APB_ADDR_W-1:0] REG_ALLOC_STATUS = 16'h0AC;
localparam logic [APB_ADDR_W-1:0] REG_DROPPED_CANDIDATES = 16'h0B0;
localparam logic [APB_ADDR_W-1:0] REG_UNTRACKED = 16'h0B4;
localparam logic [APB_ADDR_W-1:0] REG_TENANT_BASE = 16'h1000;
localparam int unsigned TENANT_STRIDE = 'h40;
localparam logic [APB_ADDR_W-1:0] TREG_WAY_MASK = 16'h00;
localparam logic [APB_ADDR_W-1:0] TREG_PROMOTIONS = 16'h18;
localparam logic [APB_ADDR_W-1:0] TREG_DEMOTIONS = 16'h1C;
localparam logic [APB_ADDR_W-1:0] TREG_HOT_THRESHOLD = 16'h20;
localparam logic [APB_ADDR_W-1:0] TREG_HOT_QUOTA = 16'h24;
localparam logic [APB_ADDR_W-1:0] TREG_FRAME_QUOTA = 16'h28;
localparam logic [APB_ADDR_W-1:0] TREG_FRAME_MIN = 16'h2C;
localparam logic [APB_ADDR_W-1:0] TREG_MIG_RATE = 16'h38;
localparam logic [APB_ADDR_W-1:0] TREG_MIG_DEPTH = 16'h3C;

localparam int unsigned TIER_PROMOTE = 1;
localparam int unsigned TIER_DEMOTE = 2;
localparam int unsigned ALLOC_REBUILD_DONE = 31;

localparam int unsigned STATUS_INIT_DONE = 0;
localparam int unsigned STATUS_TRAFFIC_ENABLE = 3;
localparam int unsigned STATUS_FLUSH_BUSY = 4;
localparam int unsigned INT_FAULT = 0;
localparam int unsigned INT_FLUSH_DONE = 1;
localparam int unsigned INT_FAULT_OVERFLOW = 2;

typedef struct {
  akm_fault_e kind;
  int unsigned source;
  int unsigned tenant;
  line_t line;
} tb_fault_t;

class tb_env;
  tb_ctx ctx;
  tb_axi_master dev[NUM_DEV_PORTS];
  tb_mem_slave hbm[NUM_HBM_PORTS];
  tb_mem_slave ddr[NUM_DDR_PORTS];
  tb_host_agent host;
  tb_apb_driver apb;
  virtual tb_apb_if sys;
  tb_addr_set dev_set;
  tb_addr_set host_set;
  cycle_t now;
  bit rst_seen;
  bit in_reset;

  function new(virtual tb_axi_if dev_if[NUM_DEV_PORTS], virtual tb_axi_if hbm_if[NUM_HBM_PORTS],
               virtual tb_axi_if ddr_if[NUM_DDR_PORTS], virtual tb_host_if host0_if,
               virtual tb_host_if host1_if, virtual tb_apb_if apb_if);
    ctx = new();
    dev_set = new();
    host_set = new();
    sys = apb_if;
    apb = new(apb_if);
    foreach (dev[p]) begin
      dev[p] = new(dev_if[p], ctx, p);
      dev[p].addr_set = dev_set;
    end
    foreach (hbm[p]) begin
      hbm[p] = new(hbm_if[p], ctx.hbm, $sformatf("hbm%0d", p), p, 1);
      hbm[p].watch = ctx.tiers;
    end
    foreach (ddr[p]) ddr[p] = new(ddr_if[p], ctx.ddr, $sformatf("ddr%0d", p), p, 0);
    host = new(host0_if, host1_if, ctx);
    host.addr_set = host_set;
    ctx.host = host;
  endfunction

  // Called at every rising clock edge, before any agent drives
  function void tick();
    bit rst_n = sys.rst_n;
    now++;
    ctx.now = now;
    tb_log::now = now;
    // Forget at the edge the agents first see reset, so that no store lands after it
    if (!rst_n && !in_reset && ctx.model.track_history) ctx.model.forget_all();
    in_reset = !rst_n;
    if (!rst_n) rst_seen = 1;
    foreach (hbm[p]) hbm[p].tick(now, rst_n);
    foreach (ddr[p]) ddr[p].tick(now, rst_n);
    foreach (dev[p]) dev[p].tick(now, rst_n);
    host.tick(now, rst_n);
  endfunction

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge sys.clk);
  endtask

  task automatic apply_reset(int unsigned length);
    sys.rst_n <= 1'b0;
    cycles(length);
    sys.rst_n <= 1'b1;
    @(posedge sys.clk);
  endtask

  // Reset, then wait until the block has opened the link and taken both host ports
  task automatic start(int unsigned limit = 5000);
    apply_reset(8);
    wait_traffic(limit);
  endtask

  task automatic wait_traffic(int unsigned limit);
    int unsigned waited = 0;
    while (!ctx.traffic_allowed(
        now
    ) && waited < limit) begin
      @(posedge sys.clk);
      waited++;
    end
    tb_log::check(ctx.traffic_allowed(now), $sformatf(
                  "host link not up %0d cycles after reset", waited));
    // First request credits come one per cycle after traffic enable
    waited = 0;
    while (waited < 200 && (host.ports[0].req_credits == 0 || host.ports[1].req_credits == 0)) begin
      @(posedge sys.clk);
      waited++;
    end
    if (host.ports[0].req_credits == 0 || host.ports[1].req_credits == 0) begin
      logic [APB_DATA_W-1:0] status;
      apb.read(REG_STATUS, status);
      tb_log::error(
          $sformatf(
          "no host request credit 200 cycles after both host ports were ready, STATUS %h", status));
    end
  endtask

  function void random_traffic(bit on);
    foreach (dev[p]) dev[p].enabled = on;
    host.enabled = on;
  endfunction

  function bit idle();
    foreach (dev[p]) if (!dev[p].idle()) return 0;
    return host.idle();
  endfunction

  // Stops new random work and waits for everything in flight
  task automatic drain(int unsigned limit = 20000);
    int unsigned waited = 0;
    random_traffic(0);
    while (!idle() && waited < limit) begin
      @(posedge sys.clk);
      waited++;
    end
    if (!idle()) begin
      string text = "";
      foreach (dev[p]) begin
        text = {
          text,
          $sformatf(
              " port%0d reads %0d writes %0d queued %0d/%0d;",
              p,
              dev[p].reads_open,
              dev[p].writes_open,
              dev[p].ar_queue.size(),
              dev[p].aw_queue.size()
          )
        };
      end
      foreach (host.ports[p]) begin
        text = {
          text,
          $sformatf(
              " host port%0d credits req %0d data %0d, given %0d/%0d/%0d, used %0d/%0d/%0d, data queued %0d;",
              p,
              host.ports[p].req_credits,
              host.ports[p].wdat_credits,
              host.ports[p].given[0],
              host.ports[p].given[1],
              host.ports[p].given[2],
              host.ports[p].used[0],
              host.ports[p].used[1],
              host.ports[p].used[2],
              host.ports[p].data_queue.size()
          )
        };
      end
      foreach (host.cache[line]) begin
        if (host.cache[line].req != null) begin
          text = {
            text,
            $sformatf(
                " host %s line %h sent %0d go %0d;",
                host.cache[line].req.op.name(),
                line,
                host.cache[line].req.is_sent,
                host.cache[line].req.got_go
            )
          };
          break;
        end
      end
      tb_log::error($sformatf("traffic did not drain in %0d cycles:%s", limit, text));
    end
  endtask

  task automatic wait_txn(tb_axi_txn txn, int unsigned limit = 20000);
    int unsigned waited = 0;
    while (!txn.done && waited < limit) begin
      @(posedge sys.clk);
      waited++;
    end
    if (!txn.done) begin
      string text;
      txn.describe(text);
      tb_log::error($sformatf("%s did not complete in %0d cycles", text, limit));
    end
  endtask

  task automatic wait_req(tb_host_req req, int unsigned limit = 20000);
    int unsigned waited = 0;
    while (!req.complete && waited < limit) begin
      @(posedge sys.clk);
      waited++;
    end
    if (!req.complete) begin
      tb_log::error($sformatf(
                    "host %s line %h did not complete in %0d cycles", req.op.name(), req.line, limit
                    ));
    end
  endtask

  // Reads every line once from the device side and checks it
  task automatic sweep(line_t lines[$], int unsigned tenant = 0);
    tb_axi_txn txns[$];
    bit done[line_t];
    foreach (lines[i]) begin
      if (done.exists(lines[i])) continue;
      done[lines[i]] = 1;
      txns.push_back(dev[i%NUM_DEV_PORTS].read_line(lines[i], AXI_ID_W'(i % 8), AXI_USER_W'(tenant)
                     ));
      if (txns.size() >= 32) begin
        wait_txn(txns[0]);
        void'(txns.pop_front());
      end
    end
    foreach (txns[i]) wait_txn(txns[i]);
  endtask

  // Under traffic new faults may arrive while the queue is read, so `quiet` asks for an empty
  // queue at the end only when nothing more can come
  task automatic read_faults(ref tb_fault_t faults[$], input int unsigned limit = FAULT_DEPTH + 1,
                             input bit quiet = 1);
    logic [APB_DATA_W-1:0] count;
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] line;
    faults.delete();
    apb.read(REG_FAULT_COUNT, count);
    for (int unsigned i = 0; i < count[4:0] && i < limit; i++) begin
      tb_fault_t fault;
      apb.read(REG_FAULT_INFO, info);
      apb.read(REG_FAULT_LINE, line);
      tb_log::check(info[31], $sformatf("fault %0d of %0d has valid clear", i, count[4:0]));
      fault.kind   = akm_fault_e'(info[3:0]);
      fault.source = info[11:8];
      fault.tenant = info[19:16];
      fault.line   = line;
      faults.push_back(fault);
      $display("fault %0d: %s source %0d tenant %0d line %h", i, fault.kind.name(), fault.source,
               fault.tenant, fault.line);
      apb.write(REG_FAULT_POP, 32'h1);
    end
    if (!quiet) return;
    apb.read(REG_FAULT_COUNT, count);
    tb_log::check(count[4:0] == 0, $sformatf("fault queue holds %0d after popping", count[4:0]));
  endtask

  task automatic flush(line_t low, line_t high, bit invalidate, int unsigned limit = 20000);
    logic [APB_DATA_W-1:0] status;
    int unsigned waited = 0;
    apb.write(REG_FLUSH_LO, low);
    apb.write(REG_FLUSH_HI, high);
    apb.write(REG_FLUSH_CMD, invalidate ? 32'h3 : 32'h1);
    do begin
      cycles(20);
      waited += 20;
      apb.read(REG_STATUS, status);
    end while (status[STATUS_FLUSH_BUSY] && waited < limit);
    tb_log::check(!status[STATUS_FLUSH_BUSY], $sformatf(
                  "flush of %h..%h still busy after %0d cycles", low, high, waited));
    apb.read(REG_INT_STATUS, status);
    tb_log::check(status[INT_FLUSH_DONE], "FLUSH_DONE not set after a flush");
    apb.write(REG_INT_STATUS, 32'h1 << INT_FLUSH_DONE);
  endtask

  // Tiering set-up through APB

  function logic [APB_ADDR_W-1:0] tenant_reg(int unsigned tenant, logic [APB_ADDR_W-1:0] offset);
    return REG_TENANT_BASE + APB_ADDR_W'(TENANT_STRIDE * tenant) + offset;
  endfunction

  task automatic set_tenant(int unsigned tenant, logic [APB_ADDR_W-1:0] offset,
                            logic [APB_DATA_W-1:0] value);
    apb.write(tenant_reg(tenant, offset), value);
    if (offset == TREG_FRAME_QUOTA) begin
      ctx.tiers.frame_quota[tenant] = value;
      ctx.tiers.quota_known = 1;
    end
  endtask

  task automatic set_all_tenants(logic [APB_ADDR_W-1:0] offset, logic [APB_DATA_W-1:0] value);
    for (int t = 0; t < NUM_TENANTS; t++) set_tenant(t, offset, value);
  endtask

  task automatic read_tenant(int unsigned tenant, logic [APB_ADDR_W-1:0] offset,
                             output logic [APB_DATA_W-1:0] value);
    apb.read(tenant_reg(tenant, offset), value);
  endtask

  // Usable frames shrunk to a few hundred; the table regions stay at their reset bases
  task automatic set_frames(longint unsigned first, longint unsigned count);
    apb.write(REG_FRAME_FIRST, 32'(first));
    apb.write(REG_FRAME_COUNT, 32'(count));
    ctx.tiers.frame_first = first;
    ctx.tiers.frame_count = count;
  endtask

  task automatic wait_rebuild(int unsigned limit = 20000);
    logic [APB_DATA_W-1:0] status;
    int unsigned waited = 0;
    do begin
      apb.read(REG_ALLOC_STATUS, status);
      if (status[ALLOC_REBUILD_DONE]) break;
      cycles(50);
      waited += 50;
    end while (waited < limit);
    tb_log::check(status[ALLOC_REBUILD_DONE], $sformatf(
                  "ALLOC_STATUS %h: rebuild not done %0d cycles after start-up", status, waited));
  endtask

  function int unsigned free_frames_of(logic [APB_DATA_W-1:0] status);
    return status[FRAME_COUNT_W-1:0];
  endfunction

  // Reset, shrink the frames before traffic starts, then wait for traffic and the rebuild
  task automatic start_tiered(longint unsigned first, longint unsigned count);
    apply_reset(8);
    set_frames(first, count);
    wait_traffic(5000);
    wait_rebuild();
  endtask

  // Waits for the page's remap entry to change at or after a cycle
  task automatic wait_remap_change(longint unsigned page, cycle_t since, int unsigned limit,
                                   output cycle_t at, output logic [31:0] entry);
    int unsigned waited = 0;
    at = ctx.tiers.remap_change_at(page, since, entry);
    while (at == NEVER && waited < limit) begin
      @(posedge sys.clk);
      waited++;
      at = ctx.tiers.remap_change_at(page, since, entry);
    end
  endtask

  // Waits for a frame table write that hands a frame to the page
  task automatic wait_frame_take(longint unsigned page, cycle_t since, int unsigned limit,
                                 output cycle_t at, output longint unsigned frame);
    int unsigned waited = 0;
    at = ctx.tiers.frame_take_at(page, since, frame);
    while (at == NEVER && waited < limit) begin
      @(posedge sys.clk);
      waited++;
      at = ctx.tiers.frame_take_at(page, since, frame);
    end
  endtask

  // Waits until no memory port has anything in flight for a number of cycles in a row
  task automatic wait_memory_quiet(int unsigned quiet, int unsigned limit = 40000);
    int unsigned calm = 0;
    int unsigned waited = 0;
    int unsigned last_reads = 0;
    int unsigned last_writes = 0;
    while (calm < quiet && waited < limit) begin
      int unsigned reads = 0;
      int unsigned writes = 0;
      bit busy = 0;
      @(posedge sys.clk);
      waited++;
      foreach (hbm[p]) begin
        reads += hbm[p].reads;
        writes += hbm[p].writes;
        if (!hbm[p].idle()) busy = 1;
      end
      foreach (ddr[p]) begin
        reads += ddr[p].reads;
        writes += ddr[p].writes;
        if (!ddr[p].idle()) busy = 1;
      end
      if (busy || reads != last_reads || writes != last_writes) calm = 0;
      else calm++;
      last_reads  = reads;
      last_writes = writes;
    end
    tb_log::check(calm >= quiet, $sformatf(
                  "memory ports still busy %0d cycles after the traffic stopped", waited));
  endtask

  // Where a line lives below the cache, from the test's own remap entries
  function void home_of(line_t line, output tb_sparse_mem mem, output longint unsigned mem_line);
    logic [31:0] entry = ctx.hbm.peek_word(
        (longint'(RESET_REMAP_BASE) << PAGE_OFFSET_W) + 4 * longint'(page_of(line))
    );
    if (entry[22]) begin
      mem = ctx.hbm;
      mem_line = {entry[FRAME_W-1:0], line[LINE_IN_PAGE_W-1:0]};
    end else begin
      mem = ctx.ddr;
      mem_line = line;
    end
  endfunction

  function void preload(line_t line, line_data_t data);
    tb_sparse_mem mem;
    longint unsigned mem_line;
    home_of(line, mem, mem_line);
    mem.poke(mem_line, data);
    ctx.model.preload(line, data);
  endfunction

  function void set_memory_latency(int unsigned low, int unsigned high, int unsigned ready,
                                   bit fixed);
    foreach (hbm[p]) begin
      hbm[p].latency_min   = low;
      hbm[p].latency_max   = high;
      hbm[p].ready_percent = ready;
      hbm[p].fixed_latency = fixed;
    end
    foreach (ddr[p]) begin
      ddr[p].latency_min   = low;
      ddr[p].latency_max   = high;
      ddr[p].ready_percent = ready;
      ddr[p].fixed_latency = fixed;
    end
  endfunction
endclass
