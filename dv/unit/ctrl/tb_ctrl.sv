// Testbench for control: APB register model, fault queue model, counter
// models, bank models that take probes with random stalls and a migration
// engine model for flip commands and drains.
module tb_ctrl;
  import akm_pkg::*;

  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_STATUS = 16'h0004;
  localparam logic [15:0] ADDR_REMAP_BASE = 16'h0010;
  localparam logic [15:0] ADDR_FRAME_TABLE_BASE = 16'h0014;
  localparam logic [15:0] ADDR_BITMAP_BASE = 16'h0018;
  localparam logic [15:0] ADDR_FRAME_FIRST = 16'h001C;
  localparam logic [15:0] ADDR_FRAME_COUNT = 16'h0020;
  localparam logic [15:0] ADDR_INT_STATUS = 16'h0030;
  localparam logic [15:0] ADDR_INT_ENABLE = 16'h0034;
  localparam logic [15:0] ADDR_FAULT_COUNT = 16'h0040;
  localparam logic [15:0] ADDR_FAULT_INFO = 16'h0044;
  localparam logic [15:0] ADDR_FAULT_LINE = 16'h0048;
  localparam logic [15:0] ADDR_FAULT_POP = 16'h004C;
  localparam logic [15:0] ADDR_FLUSH_LO = 16'h0060;
  localparam logic [15:0] ADDR_FLUSH_HI = 16'h0064;
  localparam logic [15:0] ADDR_FLUSH_CMD = 16'h0068;
  localparam logic [15:0] ADDR_FLIP_PAGE = 16'h0080;
  localparam logic [15:0] ADDR_FLIP_CMD = 16'h0084;
  localparam logic [15:0] ADDR_FLIP_STATUS = 16'h0088;
  localparam logic [15:0] ADDR_TIER_CTRL = 16'h00A0;
  localparam logic [15:0] ADDR_EPOCH_CYCLES = 16'h00A4;
  localparam logic [15:0] ADDR_FREE_WATERMARK = 16'h00A8;
  localparam logic [15:0] ADDR_ALLOC_STATUS = 16'h00AC;
  localparam logic [15:0] ADDR_DROPPED_CANDIDATES = 16'h00B0;
  localparam logic [15:0] ADDR_UNTRACKED = 16'h00B4;
  localparam logic [15:0] TENANT_BASE = 16'h1000;
  localparam int unsigned TENANT_STRIDE = 'h40;
  localparam int unsigned LINE_LIMIT = NUM_BANKS * BANK_SETS * BANK_WAYS;
  localparam int unsigned WAY_STEPS = BANK_SETS * BANK_WAYS;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned cycle_limit;
  string test_name;
  int unsigned errors;

  // Block and its neighbours
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;
  logic [NUM_HOST_PORTS-1:0] hl_link_up;
  logic [NUM_HOST_PORTS-1:0] hl_host_ready;

  akm_cfg_if cfg_if ();
  akm_bank_stat_if stat_if[NUM_BANKS] ();
  akm_line_req_if probe_if[NUM_BANKS] ();
  akm_fault_if fault_if[NUM_FAULT_SOURCES] ();
  akm_tier_stat_if tier_if ();
  akm_flip_ctrl_if flip_if ();

  akm_ctrl u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .hl_link_up(hl_link_up),
      .hl_host_ready(hl_host_ready),
      .cfg(cfg_if),
      .stat(stat_if),
      .tier(tier_if),
      .probe(probe_if),
      .fault(fault_if),
      .flip(flip_if)
  );

  // Drives of the bank and fault interfaces
  logic [NUM_BANKS-1:0] hit_drive;
  logic [NUM_BANKS-1:0] miss_drive;
  logic [NUM_BANKS-1:0][TENANT_W-1:0] tenant_drive;
  logic [NUM_BANKS-1:0] init_done_drive;
  logic [NUM_BANKS-1:0] probe_ready_drive;
  logic [NUM_BANKS-1:0] probe_done_drive;
  logic [NUM_BANKS-1:0] probe_valid_seen;
  akm_line_req_t probe_req_seen[NUM_BANKS];
  logic [NUM_FAULT_SOURCES-1:0] fault_valid_drive;
  akm_fault_t fault_drive[NUM_FAULT_SOURCES];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_wires
    assign stat_if[b].hit = hit_drive[b];
    assign stat_if[b].miss = miss_drive[b];
    assign stat_if[b].tenant = tenant_drive[b];
    assign stat_if[b].init_done = init_done_drive[b];
    assign stat_if[b].probe_done = probe_done_drive[b];
    assign probe_if[b].ready = probe_ready_drive[b];
    assign probe_valid_seen[b] = probe_if[b].valid;
    assign probe_req_seen[b] = probe_if[b].req;
  end

  // The host agent's own fault queue can stand in for source 8
  localparam int unsigned HOST_INPUTS = 8;
  localparam int unsigned HOST_DEPTH = 4;
  bit host_queue_on;
  logic [HOST_INPUTS-1:0] host_report_valid;
  akm_fault_t [HOST_INPUTS-1:0] host_report;
  logic host_fault_valid;
  akm_fault_t host_fault;
  logic [NUM_FAULT_SOURCES-1:0] fault_valid_seen;
  akm_fault_t fault_seen[NUM_FAULT_SOURCES];

  akm_host_fault_queue #(
      .INPUTS(HOST_INPUTS),
      .DEPTH (HOST_DEPTH)
  ) u_host_queue (
      .clk(clk),
      .rst_n(rst_n),
      .report_valid(host_report_valid),
      .report(host_report),
      .fault_valid(host_fault_valid),
      .fault(host_fault)
  );

  for (genvar i = 0; i < NUM_FAULT_SOURCES; i++) begin : g_fault_wires
    if (i == FSRC_HOST) begin : g_host
      assign fault_valid_seen[i] = host_queue_on ? host_fault_valid : fault_valid_drive[i];
      assign fault_seen[i] = host_queue_on ? host_fault : fault_drive[i];
    end else begin : g_other
      assign fault_valid_seen[i] = fault_valid_drive[i];
      assign fault_seen[i] = fault_drive[i];
    end
    assign fault_if[i].valid = fault_valid_seen[i];
    assign fault_if[i].fault = fault_seen[i];
  end

  // Tiering events and allocator status
  logic [2:0] untracked_drive;
  logic [2:0] hot_dropped_drive;
  logic mig_dropped_drive;
  logic promoted_drive;
  logic [TENANT_W-1:0] promoted_tenant_drive;
  logic demoted_drive;
  logic [TENANT_W-1:0] demoted_tenant_drive;
  logic [FRAME_COUNT_W-1:0] free_frames_drive;
  logic rebuild_done_drive;

  assign tier_if.untracked = untracked_drive;
  assign tier_if.hot_dropped = hot_dropped_drive;
  assign tier_if.hot_ready = 1'b1;
  assign tier_if.mig_dropped = mig_dropped_drive;
  assign tier_if.promoted = promoted_drive;
  assign tier_if.promoted_tenant = promoted_tenant_drive;
  assign tier_if.demoted = demoted_drive;
  assign tier_if.demoted_tenant = demoted_tenant_drive;
  assign tier_if.free_frames = free_frames_drive;
  assign tier_if.rebuild_done = rebuild_done_drive;

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > cycle_limit) begin
      $display("ERROR watchdog: test %s still running after %0d cycles", test_name, cycle_limit);
      $fatal(1);
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  task automatic require(input bit condition, input string message);
    if (!condition) begin
      fail(message);
    end
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Bank models: random probe stalls, probe_done after a random delay
  int unsigned probe_ready_percent[NUM_BANKS];
  int unsigned done_min_delay;
  int unsigned done_max_delay;
  akm_line_req_t probe_log[NUM_BANKS][$];
  longint unsigned done_due[NUM_BANKS][$];
  bit done_is_flip[NUM_BANKS][$];
  int unsigned open_flip_probes;
  int unsigned open_flush_probes;
  int unsigned mixed_probes;

  function automatic bit is_flip_op(akm_op_e op);
    return (op == OP_PRB_FLIP_DEV) || (op == OP_PRB_FLIP_HOST);
  endfunction

  function automatic int unsigned pending_dones();
    int unsigned total = 0;
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      total += done_due[b].size();
    end
    return total;
  endfunction

  longint unsigned first_flush_probe_cycle;
  longint unsigned first_flip_probe_cycle;
  longint unsigned last_flush_probe_cycle;

  function automatic void clear_probe_logs();
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      probe_log[b].delete();
    end
    first_flush_probe_cycle = 0;
    first_flip_probe_cycle  = 0;
  endfunction

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_model
    always @(posedge clk) begin
      if (!rst_n) begin
        done_due[b].delete();
        done_is_flip[b].delete();
        open_flip_probes = 0;
        open_flush_probes = 0;
        probe_ready_drive[b] <= 1'b0;
        probe_done_drive[b]  <= 1'b0;
      end else begin
        int due_index;
        if (probe_valid_seen[b] && probe_ready_drive[b]) begin
          bit flip;
          flip = is_flip_op(probe_req_seen[b].op);
          if (flip ? (open_flush_probes != 0) : (open_flip_probes != 0)) begin
            mixed_probes++;
            fail($sformatf("%s probe to bank %0d while %s probes are open",
                           flip ? "flip" : "flush", b, flip ? "flush" : "flip"));
          end
          if (flip) begin
            open_flip_probes++;
            if (first_flip_probe_cycle == 0) begin
              first_flip_probe_cycle = cycle;
            end
          end else begin
            open_flush_probes++;
            last_flush_probe_cycle = cycle;
            if (first_flush_probe_cycle == 0) begin
              first_flush_probe_cycle = cycle;
            end
          end
          probe_log[b].push_back(probe_req_seen[b]);
          done_due[b].push_back(cycle + 64'($urandom_range(done_max_delay, done_min_delay)));
          done_is_flip[b].push_back(flip);
        end
        due_index = -1;
        for (int i = 0; i < done_due[b].size(); i++) begin
          if (done_due[b][i] <= cycle && due_index < 0) begin
            due_index = i;
          end
        end
        probe_done_drive[b] <= (due_index >= 0);
        if (due_index >= 0) begin
          if (done_is_flip[b][due_index]) begin
            open_flip_probes--;
          end else begin
            open_flush_probes--;
          end
          done_due[b].delete(due_index);
          done_is_flip[b].delete(due_index);
        end
        probe_ready_drive[b] <= ($urandom_range(99) < probe_ready_percent[b]);
      end
    end
  end


  // Migration engine model: takes flip commands with random stalls and ends
  // each after a random delay, and raises drains when a test asks
  typedef struct {
    logic [PAGE_W-1:0] page;
    bit to_device;
    logic [TENANT_W-1:0] tenant;
  } flip_cmd_t;

  int unsigned cmd_ready_percent;
  int unsigned cmd_min_delay;
  int unsigned cmd_max_delay;
  int unsigned cmd_err_percent;
  logic cmd_ready_drive;
  logic cmd_done_drive;
  logic cmd_err_drive;
  flip_cmd_t cmd_log[$];
  longint unsigned cmd_done_due;
  bit cmd_open;
  bit cmd_err_planned;
  int unsigned cmd_dones;
  bit last_cmd_err;

  logic drain_valid_drive;
  logic [PAGE_W-1:0] drain_page_drive;
  logic drain_to_device_drive;
  int unsigned drains_taken;
  int unsigned drains_done;
  longint unsigned drain_taken_cycle;
  longint unsigned drain_done_cycle;

  assign flip_if.cmd_ready = cmd_ready_drive;
  assign flip_if.cmd_done = cmd_done_drive;
  assign flip_if.cmd_err = cmd_err_drive;
  assign flip_if.drain_valid = drain_valid_drive;
  assign flip_if.drain_page = drain_page_drive;
  assign flip_if.drain_to_device = drain_to_device_drive;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_ready_drive <= 1'b0;
      cmd_done_drive <= 1'b0;
      cmd_err_drive <= 1'b0;
      cmd_open = 1'b0;
      drain_valid_drive <= 1'b0;
    end else begin
      cmd_done_drive <= 1'b0;
      cmd_err_drive  <= 1'b0;
      if (flip_if.cmd_valid && cmd_ready_drive) begin
        if (cmd_open) begin
          fail("second flip command while one is open");
        end
        cmd_log.push_back('{flip_if.cmd_page, flip_if.cmd_to_device, flip_if.cmd_tenant});
        cmd_open = 1'b1;
        cmd_done_due = cycle + 64'($urandom_range(cmd_max_delay, cmd_min_delay));
        cmd_err_planned = ($urandom_range(99) < cmd_err_percent);
      end else if (cmd_open && cycle >= cmd_done_due) begin
        cmd_open = 1'b0;
        cmd_dones++;
        last_cmd_err = cmd_err_planned;
        cmd_done_drive <= 1'b1;
        cmd_err_drive  <= cmd_err_planned;
      end
      cmd_ready_drive <= ($urandom_range(99) < cmd_ready_percent);

      if (drain_valid_drive && flip_if.drain_ready) begin
        drain_valid_drive <= 1'b0;
        drains_taken++;
        drain_taken_cycle = cycle;
        if (open_flush_probes != 0) begin
          fail($sformatf("drain taken with %0d flush probes open", open_flush_probes));
        end
      end
      if (flip_if.drain_done) begin
        drains_done++;
        drain_done_cycle = cycle;
        if (drains_done > drains_taken) begin
          fail("drain_done without a drain");
        end
        if (open_flip_probes != 0) begin
          fail($sformatf("drain_done with %0d flip probes open", open_flip_probes));
        end
      end
    end
  end

  longint unsigned irq_rise_cycle;
  logic irq_q;

  always @(posedge clk) begin
    if (irq && !irq_q) begin
      irq_rise_cycle = cycle;
    end
    irq_q <= irq;
  end

  // APB master
  // Drives change one time unit after the clock edge, so the block samples
  // them at the next edge whichever process runs first
  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit slverr);
    int unsigned waited;
    #1;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    @(posedge clk);
    #1;
    apb_penable = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!apb_pready && waited < 16);
    if (!apb_pready) begin
      fail($sformatf("APB access to %h never completed", addr));
    end
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit slverr;
    apb_access(1'b1, addr, wdata, rdata, slverr);
    require(!slverr, $sformatf("write to %h answered PSLVERR", addr));
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] rdata);
    bit slverr;
    apb_access(1'b0, addr, '0, rdata, slverr);
    require(!slverr, $sformatf("read of %h answered PSLVERR", addr));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    require(rdata === expected, $sformatf(
            "%s (%h) read %h, expected %h", what, addr, rdata, expected));
  endtask

  function automatic logic [15:0] tenant_addr(int unsigned tenant, int unsigned offset);
    return TENANT_BASE + 16'(tenant * TENANT_STRIDE + offset);
  endfunction

  task automatic apply_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic set_defaults();
    hit_drive <= '0;
    miss_drive <= '0;
    tenant_drive <= '0;
    init_done_drive <= '0;
    hl_host_ready <= '0;
    fault_valid_drive <= '0;
    host_queue_on = 1'b0;
    host_report_valid <= '0;
    free_frames_drive <= '0;
    rebuild_done_drive <= 1'b0;
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      probe_ready_percent[b] = 100;
    end
    done_min_delay = 1;
    done_max_delay = 1;
    cmd_ready_percent = 100;
    cmd_min_delay = 1;
    cmd_max_delay = 1;
    cmd_err_percent = 0;
  endtask

  // Register model
  typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
    logic [31:0] reset_value;
  } reg_info_t;

  reg_info_t rw_regs[$];
  logic [31:0] model_value[logic [15:0]];

  function automatic void build_register_model();
    rw_regs.delete();
    rw_regs.push_back('{ADDR_REMAP_BASE, 32'h003F_FFFF, 32'(RESET_REMAP_BASE)});
    rw_regs.push_back('{ADDR_FRAME_TABLE_BASE, 32'h003F_FFFF, 32'(RESET_FRAME_TABLE_BASE)});
    rw_regs.push_back('{ADDR_BITMAP_BASE, 32'h003F_FFFF, 32'(RESET_BITMAP_BASE)});
    rw_regs.push_back('{ADDR_FRAME_FIRST, 32'h003F_FFFF, 32'(RESET_FRAME_FIRST)});
    rw_regs.push_back('{ADDR_FRAME_COUNT, 32'h007F_FFFF, 32'(RESET_FRAME_COUNT)});
    rw_regs.push_back('{ADDR_INT_ENABLE, 32'h0000_0007, 32'h0});
    rw_regs.push_back('{ADDR_FLUSH_LO, 32'hFFFF_FFFF, 32'h0});
    rw_regs.push_back('{ADDR_FLUSH_HI, 32'hFFFF_FFFF, 32'h0});
    rw_regs.push_back('{ADDR_FLIP_PAGE, 32'h03FF_FFFF, 32'h0});
    rw_regs.push_back('{ADDR_TIER_CTRL, 32'h0000_0003, 32'h0});
    rw_regs.push_back('{ADDR_EPOCH_CYCLES, 32'h00FF_FFFF, 32'd65536});
    rw_regs.push_back('{ADDR_FREE_WATERMARK, 32'h007F_FFFF, 32'd16});
    rw_regs.push_back('{ADDR_DROPPED_CANDIDATES, 32'hFFFF_FFFF, 32'h0});
    rw_regs.push_back('{ADDR_UNTRACKED, 32'hFFFF_FFFF, 32'h0});
    for (int t = 0; t < int'(NUM_TENANTS); t++) begin
      rw_regs.push_back('{tenant_addr(t, 'h00), 32'h0000_FFFF, 32'h0000_FFFF});
      rw_regs.push_back('{tenant_addr(t, 'h04), 32'h0000_00FF, 32'h0});
      rw_regs.push_back('{tenant_addr(t, 'h08), 32'h0000_00FF, 32'd128});
      rw_regs.push_back('{tenant_addr(t, 'h10), 32'hFFFF_FFFF, 32'h0});
      rw_regs.push_back('{tenant_addr(t, 'h14), 32'hFFFF_FFFF, 32'h0});
      rw_regs.push_back('{tenant_addr(t, 'h18), 32'hFFFF_FFFF, 32'h0});
      rw_regs.push_back('{tenant_addr(t, 'h1C), 32'hFFFF_FFFF, 32'h0});
      rw_regs.push_back('{tenant_addr(t, 'h20), 32'h0000_00FF, 32'd64});
      rw_regs.push_back('{tenant_addr(t, 'h24), 32'h0000_7FFF, 32'd1024});
      rw_regs.push_back('{tenant_addr(t, 'h28), 32'h007F_FFFF, 32'h0});
      rw_regs.push_back('{tenant_addr(t, 'h2C), 32'h007F_FFFF, 32'h0});
      rw_regs.push_back('{tenant_addr(t, 'h30), 32'h0000_FFFF, 32'h0});
      rw_regs.push_back('{tenant_addr(t, 'h34), 32'h0000_FFFF, 32'h0});
      rw_regs.push_back('{tenant_addr(t, 'h38), 32'h0000_FFFF, 32'h0});
      rw_regs.push_back('{tenant_addr(t, 'h3C), 32'h0000_FFFF, 32'h0});
    end
    model_value.delete();
    foreach (rw_regs[i]) begin
      model_value[rw_regs[i].addr] = rw_regs[i].reset_value;
    end
  endfunction

  // Register map of the specification: the global and tiering registers,
  // and in each tenant's 64 bytes every word but +0x0C
  function automatic bit is_mapped(logic [15:0] addr);
    if (addr[1:0] != 2'b00) begin
      return 1'b0;
    end
    if (addr[15:10] == 6'b000100) begin
      return addr[5:0] != 6'h0C;
    end
    case (addr)
      ADDR_ID, ADDR_STATUS, ADDR_REMAP_BASE, ADDR_FRAME_TABLE_BASE, ADDR_BITMAP_BASE,
      ADDR_FRAME_FIRST, ADDR_FRAME_COUNT, ADDR_INT_STATUS, ADDR_INT_ENABLE, ADDR_FAULT_COUNT,
      ADDR_FAULT_INFO, ADDR_FAULT_LINE, ADDR_FAULT_POP, ADDR_FLUSH_LO, ADDR_FLUSH_HI,
      ADDR_FLUSH_CMD, ADDR_FLIP_PAGE, ADDR_FLIP_CMD, ADDR_FLIP_STATUS, ADDR_TIER_CTRL,
      ADDR_EPOCH_CYCLES, ADDR_FREE_WATERMARK, ADDR_ALLOC_STATUS, ADDR_DROPPED_CANDIDATES,
      ADDR_UNTRACKED:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Configuration limits of the specification: MSHR_MAX at least 1, the
  // MSHR minimums at most 128 in all and, when they take all 128, none of
  // them 0, and the frame minimums at most FRAME_COUNT in all
  function automatic bit write_refused(logic [15:0] addr, logic [31:0] value);
    longint unsigned sum;
    bit zero;
    if (addr == ADDR_FRAME_COUNT) begin
      sum = 0;
      for (int u = 0; u < int'(NUM_TENANTS); u++) begin
        sum += model_value[tenant_addr(u, 'h2C)];
      end
      return sum > longint'(value & 32'h007F_FFFF);
    end
    if (addr[15:10] != 6'b000100) begin
      return 1'b0;
    end
    case (addr[5:0])
      6'h08: return (value & 32'hFF) == 0;
      6'h04: begin
        sum  = 0;
        zero = 1'b0;
        for (int u = 0; u < int'(NUM_TENANTS); u++) begin
          longint unsigned minimum;
          minimum = (u == int'(addr[9:6])) ? longint'(value & 32'hFF)
              : longint'(model_value[tenant_addr(u, 'h04)]);
          sum += minimum;
          zero |= (minimum == 0);
        end
        return (sum > 128) || (sum == 128 && zero);
      end
      6'h2C: begin
        sum = 0;
        for (int u = 0; u < int'(NUM_TENANTS); u++) begin
          sum += (u == int'(addr[9:6])) ? longint'(value & 32'h007F_FFFF)
              : longint'(model_value[tenant_addr(u, 'h2C)]);
        end
        return sum > longint'(model_value[ADDR_FRAME_COUNT]);
      end
      default: return 1'b0;
    endcase
  endfunction

  // A write of a limited register, with the verdict checked against the
  // model, and the model updated when it is taken
  task automatic limited_write(input logic [15:0] addr, input logic [31:0] value,
                               input logic [31:0] mask);
    logic [31:0] rdata;
    bit slverr;
    bit refused;
    refused = write_refused(addr, value);
    apb_access(1'b1, addr, value, rdata, slverr);
    require(slverr == refused, $sformatf(
            "write of %h to %h answered PSLVERR %0d, expected %0d", value, addr, slverr, refused));
    if (!refused) begin
      model_value[addr] = value & mask;
    end
  endtask

  // Read every RW register and compare with the model
  task automatic check_all_rw(input string when);
    foreach (rw_regs[i]) begin
      expect_read(rw_regs[i].addr, model_value[rw_regs[i].addr], when);
    end
  endtask

  // Configuration outputs follow the registers
  task automatic check_cfg(input string when);
    akm_cfg_t cfg;
    cfg = cfg_if.cfg;
    require(32'(cfg.remap_base) == model_value[ADDR_REMAP_BASE], {when, ": cfg remap_base"});
    require(32'(cfg.frame_table_base) == model_value[ADDR_FRAME_TABLE_BASE], {
            when, ": cfg frame_table_base"});
    require(32'(cfg.bitmap_base) == model_value[ADDR_BITMAP_BASE], {when, ": cfg bitmap_base"});
    require(32'(cfg.frame_first) == model_value[ADDR_FRAME_FIRST], {when, ": cfg frame_first"});
    require(32'(cfg.frame_count) == model_value[ADDR_FRAME_COUNT], {when, ": cfg frame_count"});
    for (int t = 0; t < int'(NUM_TENANTS); t++) begin
      logic [15:0] mask;
      mask = model_value[tenant_addr(t, 'h00)][15:0];
      require(cfg.way_mask[t] == ((mask == 0) ? 16'hFFFF : mask), $sformatf(
              "%s: cfg way_mask of tenant %0d", when, t));
      require(32'(cfg.mshr_min[t]) == model_value[tenant_addr(t, 'h04)], $sformatf(
              "%s: cfg mshr_min of tenant %0d", when, t));
      require(32'(cfg.mshr_max[t]) == model_value[tenant_addr(t, 'h08)], $sformatf(
              "%s: cfg mshr_max of tenant %0d", when, t));
      require(32'(cfg.hot_threshold[t]) == model_value[tenant_addr(t, 'h20)], $sformatf(
              "%s: cfg hot_threshold of tenant %0d", when, t));
      require(32'(cfg.hot_quota[t]) == model_value[tenant_addr(t, 'h24)], $sformatf(
              "%s: cfg hot_quota of tenant %0d", when, t));
      require(32'(cfg.frame_quota[t]) == model_value[tenant_addr(t, 'h28)], $sformatf(
              "%s: cfg frame_quota of tenant %0d", when, t));
      require(32'(cfg.frame_min[t]) == model_value[tenant_addr(t, 'h2C)], $sformatf(
              "%s: cfg frame_min of tenant %0d", when, t));
      require(32'(cfg.ingress_rate[t].rate) == model_value[tenant_addr(t, 'h30)], $sformatf(
              "%s: cfg ingress_rate of tenant %0d", when, t));
      require(32'(cfg.ingress_depth[t]) == model_value[tenant_addr(t, 'h34)], $sformatf(
              "%s: cfg ingress_depth of tenant %0d", when, t));
      require(32'(cfg.mig_rate[t].rate) == model_value[tenant_addr(t, 'h38)], $sformatf(
              "%s: cfg mig_rate of tenant %0d", when, t));
      require(32'(cfg.mig_depth[t]) == model_value[tenant_addr(t, 'h3C)], $sformatf(
              "%s: cfg mig_depth of tenant %0d", when, t));
    end
    require(cfg.promote_enable == model_value[ADDR_TIER_CTRL][0], {when, ": cfg promote_enable"});
    require(cfg.demote_enable == model_value[ADDR_TIER_CTRL][1], {when, ": cfg demote_enable"});
    require(32'(cfg.epoch_cycles) == model_value[ADDR_EPOCH_CYCLES], {when, ": cfg epoch_cycles"});
    require(32'(cfg.free_watermark) == model_value[ADDR_FREE_WATERMARK], {
            when, ": cfg free_watermark"});
  endtask

  task automatic check_reset_values(input string when);
    expect_read(ADDR_ID, 32'h414B_4D01, {when, ": ID"});
    expect_read(ADDR_INT_STATUS, 32'h0, {when, ": INT_STATUS"});
    expect_read(ADDR_FAULT_COUNT, 32'h0, {when, ": FAULT_COUNT"});
    expect_read(ADDR_FAULT_INFO, 32'h0, {when, ": FAULT_INFO"});
    expect_read(ADDR_FAULT_LINE, 32'h0, {when, ": FAULT_LINE"});
    expect_read(ADDR_FAULT_POP, 32'h0, {when, ": FAULT_POP"});
    expect_read(ADDR_FLUSH_CMD, 32'h0, {when, ": FLUSH_CMD"});
    expect_read(ADDR_FLIP_CMD, 32'h0, {when, ": FLIP_CMD"});
    expect_read(ADDR_FLIP_STATUS, 32'h0, {when, ": FLIP_STATUS"});
    expect_read(ADDR_ALLOC_STATUS, 32'h0, {when, ": ALLOC_STATUS"});
    build_register_model();
    check_all_rw(when);
    check_cfg(when);
    require(irq == 1'b0, {when, ": irq"});
  endtask

  task automatic test_regs_reset();
    expect_read(ADDR_STATUS, 32'h0, "STATUS after reset");
    require(hl_link_up == '0, "link up without init done");
    require(cfg_if.cfg.traffic_enable == 1'b0, "traffic enabled after reset");
    check_reset_values("after reset");
  endtask

  task automatic test_regs_rw();
    logic [31:0] rdata;
    bit slverr;
    build_register_model();
    for (int step = 0; step < 600; step++) begin
      int unsigned choice = $urandom_range(99);
      if (choice < 45) begin
        int index = $urandom_range(rw_regs.size() - 1);
        logic [31:0] value = $urandom;
        if ($urandom_range(9) == 0) begin
          value = 0;
        end
        limited_write(rw_regs[index].addr, value, rw_regs[index].mask);
      end else if (choice < 75) begin
        int index = $urandom_range(rw_regs.size() - 1);
        expect_read(rw_regs[index].addr, model_value[rw_regs[index].addr], "RW register");
      end else if (choice < 85) begin
        // Read-only registers ignore writes
        logic [15:0] addr;
        case ($urandom_range(
            7
        ))
          0: addr = ADDR_ID;
          1: addr = ADDR_STATUS;
          2: addr = ADDR_FAULT_COUNT;
          3: addr = ADDR_FAULT_INFO;
          4: addr = ADDR_FAULT_LINE;
          5: addr = ADDR_FLIP_STATUS;
          6: addr = ADDR_ALLOC_STATUS;
          default: addr = ADDR_FLIP_CMD;
        endcase
        // A START would run a flip, which flip_cmd covers
        apb_write(addr, (addr == ADDR_FLIP_CMD) ? ($urandom & 32'hFFFF_FFFE) : $urandom);
      end else begin
        // Unmapped and misaligned addresses
        logic [15:0] addr;
        do begin
          addr = 16'($urandom);
          case ($urandom_range(
              3
          ))
            0: addr = 16'($urandom_range('hC0)) | 16'($urandom_range(3));
            1: addr = tenant_addr($urandom_range(15), 'h0C);
            default: ;
          endcase
        end while (is_mapped(
            addr
        ));
        apb_access($urandom_range(1) == 1, addr, $urandom, rdata, slverr);
        require(slverr, $sformatf("unmapped address %h answered without PSLVERR", addr));
      end
      check_cfg("after random access");
    end
    check_all_rw("after random accesses");
    expect_read(ADDR_ID, 32'h414B_4D01, "ID after writes");
    expect_read(ADDR_STATUS, 32'h0, "STATUS after writes");
    expect_read(ADDR_FLIP_STATUS, 32'h0, "FLIP_STATUS after writes");
    expect_read(ADDR_ALLOC_STATUS, 32'h0, "ALLOC_STATUS after writes");
    run(4);
    check_and_empty_queue("refused writes of random accesses");
  endtask

  // One word against the map: a read, and for an unmapped word a write too
  int unsigned gaps_seen;

  task automatic sweep_word(input logic [15:0] addr);
    logic [31:0] rdata;
    bit slverr;
    bit mapped;
    mapped = is_mapped(addr);
    apb_access(1'b0, addr, '0, rdata, slverr);
    require(slverr == !mapped, $sformatf(
            "read of %h answered PSLVERR %0d, expected %0d", addr, slverr, !mapped));
    if (mapped && model_value.exists(addr)) begin
      require(rdata == model_value[addr], $sformatf(
              "read of %h returned %h, expected %h", addr, rdata, model_value[addr]));
    end
    if (!mapped) begin
      apb_access(1'b1, addr, ($urandom_range(1) == 0) ? 32'hFFFF_FFFF : $urandom, rdata, slverr);
      require(slverr, $sformatf("write to unmapped %h answered without PSLVERR", addr));
      gaps_seen++;
    end
  endtask

  // Every word of the per-tenant tables and of the global space, and a
  // sample of the rest, after traffic enable. The per-tenant registers hold
  // random values first, so that a write that lands anyway shows.
  task automatic test_regs_gaps();
    logic [15:0] samples[$];

    init_done_drive <= '1;
    hl_host_ready   <= '1;
    run(4);
    hl_host_ready <= '0;
    require(cfg_if.cfg.traffic_enable == 1'b1, "traffic not enabled before the sweep");

    // Accepted values in every per-tenant register
    build_register_model();
    foreach (rw_regs[i]) begin
      logic [15:0] addr;
      logic [31:0] value;
      addr = rw_regs[i].addr;
      if (addr[15:10] != 6'b000100) begin
        continue;
      end
      case (addr[5:0])
        6'h04:   value = $urandom_range(7);
        6'h08:   value = $urandom_range(255, 1);
        6'h2C:   value = $urandom_range(1000);
        default: value = $urandom;
      endcase
      limited_write(addr, value, rw_regs[i].mask);
    end
    check_all_rw("before the sweep");

    // Per-tenant tables, all 16 words of all 16 tenants
    gaps_seen = 0;
    for (int t = 0; t < int'(NUM_TENANTS); t++) begin
      for (int unsigned offset = 0; offset < TENANT_STRIDE; offset += 4) begin
        sweep_word(tenant_addr(t, offset));
      end
    end
    require(gaps_seen == NUM_TENANTS, $sformatf(
            "%0d unmapped tenant words, expected %0d", gaps_seen, NUM_TENANTS));

    // Global space below the tenant tables
    for (int unsigned addr = 0; addr < 'h100; addr += 4) begin
      sweep_word(16'(addr));
    end

    // Misaligned tenant words, the space above the tables and random words
    for (int t = 0; t < int'(NUM_TENANTS); t += 5) begin
      samples.push_back(tenant_addr(t, 'h00) | 16'd1);
      samples.push_back(tenant_addr(t, 'h08) | 16'd2);
      samples.push_back(tenant_addr(t, 'h3C) | 16'd3);
    end
    samples.push_back(16'h0006);
    samples.push_back(16'h0100);
    samples.push_back(16'h0FFC);
    samples.push_back(16'h1400);
    samples.push_back(16'h1404);
    samples.push_back(16'h17FC);
    samples.push_back(16'h1800);
    samples.push_back(16'h2000);
    samples.push_back(16'h200C);
    samples.push_back(16'h8000);
    samples.push_back(16'hF00C);
    samples.push_back(16'hFFFC);
    repeat (32) begin
      samples.push_back(16'($urandom) & 16'hFFFC);
    end
    foreach (samples[i]) begin
      sweep_word(samples[i]);
    end
    $display("regs_gaps: %0d unmapped addresses answered", gaps_seen);

    // Nothing changed, and an unmapped access is not a refused write, so
    // nothing is logged
    check_all_rw("after the sweep");
    check_cfg("after the sweep");
    run(4);
    require(model_queue.size() == 0, "fault model holds entries after the sweep");
    expect_read(ADDR_FAULT_COUNT, 32'h0, "FAULT_COUNT after the sweep");
  endtask

  // One directed write of a limited register: the verdict is given by the
  // test and must agree with the model of the rule
  task automatic expect_limit(input logic [15:0] addr, input logic [31:0] value,
                              input bit refused, input string what);
    logic [31:0] old_value;
    int unsigned queued;
    require(write_refused(addr, value) == refused, {what, ": test and model of the rule disagree"});
    old_value = model_value[addr];
    queued = model_queue.size();
    limited_write(addr, value, (addr == ADDR_FRAME_COUNT || addr[5:0] == 6'h2C) ? 32'h007F_FFFF
                  : 32'h0000_00FF);
    run(3);
    if (refused) begin
      expect_read(addr, old_value, {what, ": old value kept"});
      require(model_queue.size() == queued + 1, {what, ": no fault logged"});
      if (model_queue.size() == queued + 1) begin
        require(model_refusal[queued] && model_queue[queued].kind == FLT_CFG_REFUSED
                && model_queue[queued].line == 32'(addr), {what, ": wrong fault"});
      end
    end else begin
      expect_read(addr, model_value[addr], {what, ": value taken"});
      require(model_queue.size() == queued, {what, ": fault logged for a write taken"});
    end
  endtask

  // Writes that would leave a tenant without an MSHR or overbook the MSHRs
  // or frames are refused, and the edge values are taken. The steps run from
  // one table, so the simulator builds one copy of the checks.
  typedef struct {
    logic [15:0] addr;
    logic [31:0] value;
    bit refused;
    string what;
  } limit_step_t;

  limit_step_t limit_steps[$];

  function automatic void limit_step(input logic [15:0] addr, input logic [31:0] value,
                                     input bit refused, input string what);
    limit_steps.push_back('{addr, value, refused, what});
  endfunction

  // A step at address 0 checks and empties the fault queue
  function automatic void limit_drain(input string what);
    limit_steps.push_back('{16'h0, 32'h0, 1'b0, {"queue: ", what}});
  endfunction

  task automatic test_config_limits();
    build_register_model();
    apb_write(ADDR_INT_ENABLE, 32'h1);
    model_value[ADDR_INT_ENABLE] = 32'h1;
    limit_steps.delete();

    // Reset values keep the rules, so writing them back is accepted
    for (int t = 0; t < int'(NUM_TENANTS); t++) begin
      limit_step(tenant_addr(t, 'h04), 0, 1'b0, "reset MSHR_MIN written back");
      limit_step(tenant_addr(t, 'h08), 128, 1'b0, "reset MSHR_MAX written back");
      limit_step(tenant_addr(t, 'h2C), 0, 1'b0, "reset FRAME_MIN written back");
    end
    limit_step(ADDR_FRAME_COUNT, 32'(RESET_FRAME_COUNT), 1'b0, "reset FRAME_COUNT written back");
    limit_drain("reset values");

    // MSHR_MAX
    limit_step(tenant_addr(3, 'h08), 0, 1'b1, "MSHR_MAX 0");
    limit_step(tenant_addr(3, 'h08), 32'h100, 1'b1, "MSHR_MAX 0 in its field");
    limit_step(tenant_addr(3, 'h08), 1, 1'b0, "MSHR_MAX 1");
    limit_step(tenant_addr(3, 'h08), 255, 1'b0, "MSHR_MAX 255");
    limit_step(tenant_addr(15, 'h08), 0, 1'b1, "MSHR_MAX 0 of tenant 15");
    limit_drain("MSHR_MAX");

    // One tenant alone may reserve 127, but 128 leaves the others nothing
    limit_step(tenant_addr(2, 'h04), 128, 1'b1, "one MSHR_MIN of 128");
    limit_step(tenant_addr(2, 'h04), 255, 1'b1, "one MSHR_MIN of 255");
    limit_step(tenant_addr(2, 'h04), 127, 1'b0, "one MSHR_MIN of 127");
    limit_step(tenant_addr(5, 'h04), 1, 1'b1, "minimums of 128 with tenants at 0");
    limit_step(tenant_addr(2, 'h04), 0, 1'b0, "MSHR_MIN back to 0");

    // All sixteen at 8 take 128, which is allowed only once none is 0
    for (int t = 0; t < int'(NUM_TENANTS) - 1; t++) begin
      limit_step(tenant_addr(t, 'h04), 8, 1'b0, "MSHR_MIN 8");
    end
    limit_step(tenant_addr(15, 'h04), 8, 1'b0, "sixteenth MSHR_MIN 8, 128 in all");
    limit_step(tenant_addr(7, 'h04), 9, 1'b1, "129 in all");
    limit_step(tenant_addr(7, 'h04), 8, 1'b0, "unchanged MSHR_MIN 8");
    limit_step(tenant_addr(7, 'h04), 0, 1'b0, "120 in all with tenant 7 at 0");
    limit_step(tenant_addr(9, 'h04), 16, 1'b1, "128 in all with tenant 7 at 0");
    limit_step(tenant_addr(9, 'h04), 15, 1'b0, "127 in all with tenant 7 at 0");
    limit_step(tenant_addr(7, 'h04), 1, 1'b0, "128 in all with none at 0");
    limit_step(tenant_addr(7, 'h04), 0, 1'b0, "127 in all with tenant 7 at 0 again");
    limit_drain("MSHR_MIN");

    // Frame minimums against FRAME_COUNT
    limit_step(ADDR_FRAME_COUNT, 100, 1'b0, "FRAME_COUNT 100");
    limit_step(tenant_addr(0, 'h2C), 60, 1'b0, "FRAME_MIN 60");
    limit_step(tenant_addr(1, 'h2C), 40, 1'b0, "FRAME_MIN 40, 100 in all");
    limit_step(tenant_addr(2, 'h2C), 1, 1'b1, "101 frames in all");
    limit_step(ADDR_FRAME_COUNT, 99, 1'b1, "FRAME_COUNT below the minimums");
    limit_step(ADDR_FRAME_COUNT, 100, 1'b0, "FRAME_COUNT equal to the minimums");
    limit_step(tenant_addr(0, 'h2C), 61, 1'b1, "FRAME_MIN 61, 101 in all");
    limit_step(tenant_addr(0, 'h2C), 32'h0080_003B, 1'b0, "FRAME_MIN 59 with high bits");
    limit_step(ADDR_FRAME_COUNT, 0, 1'b1, "FRAME_COUNT 0");
    limit_step(tenant_addr(15, 'h2C), 32'h007F_FFFF, 1'b1, "largest FRAME_MIN");
    limit_step(tenant_addr(0, 'h2C), 0, 1'b0, "FRAME_MIN 0");
    limit_step(tenant_addr(1, 'h2C), 0, 1'b0, "FRAME_MIN 0 again");
    limit_step(ADDR_FRAME_COUNT, 0, 1'b0, "FRAME_COUNT 0 with no minimums");
    limit_drain("frames");

    foreach (limit_steps[i]) begin
      if (limit_steps[i].addr == 16'h0) begin
        require(irq || limit_steps[i].what == "queue: reset values", {
                limit_steps[i].what, ": no interrupt for the faults queued"});
        check_and_empty_queue(limit_steps[i].what);
        check_cfg(limit_steps[i].what);
      end else begin
        expect_limit(limit_steps[i].addr, limit_steps[i].value, limit_steps[i].refused,
                     limit_steps[i].what);
      end
    end

    // Seventeen refusals in a row overflow the queue
    for (int i = 0; i < int'(FAULT_DEPTH) + 1; i++) begin
      limited_write(tenant_addr(i % NUM_TENANTS, 'h08), 0, 32'hFF);
    end
    run(3);
    require(model_overflow, "seventeen refusals did not overflow the queue");
    check_and_empty_queue("seventeen refusals");
    check_all_rw("after the limit tests");
  endtask

  // Every write of a bucket register raises the refill strobe, unchanged
  // values included, which the strobe monitor checks cycle by cycle
  task automatic test_bucket_refill();
    int unsigned offsets[4] = '{'h30, 'h34, 'h38, 'h3C};
    build_register_model();
    for (int step = 0; step < 200; step++) begin
      int unsigned t;
      int unsigned offset;
      logic [15:0] addr;
      logic [31:0] value;
      t = $urandom_range(NUM_TENANTS - 1);
      offset = offsets[$urandom_range(3)];
      addr = tenant_addr(t, offset);
      value = ($urandom_range(1) == 0) ? model_value[addr] : 32'($urandom_range(65535));
      if ($urandom_range(3) == 0) begin
        // Back-to-back writes of one register
        apb_write(addr, value);
      end
      apb_write(addr, value);
      model_value[addr] = value & 32'hFFFF;
      if ($urandom_range(4) == 0) begin
        // Another register of the tenant raises no strobe
        value = $urandom;
        apb_write(tenant_addr(t, 'h20), value);
        model_value[tenant_addr(t, 'h20)] = value & 32'hFF;
      end
      check_cfg("after a bucket write");
    end
    run(2);
    require(refills_checked >= 200, $sformatf("only %0d refill strobes checked", refills_checked));
    check_all_rw("after bucket writes");
  endtask

  // Start-up gating
  task automatic test_startup();
    int unsigned order[NUM_BANKS];
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      order[b] = b;
    end
    order.shuffle();
    for (int i = 0; i < int'(NUM_BANKS); i++) begin
      run($urandom_range(40, 5));
      require(hl_link_up == '0, "link up before every bank finished");
      init_done_drive[order[i]] <= 1'b1;
      hl_host_ready[0] <= (i == 1);
      @(posedge clk);
      hl_host_ready[0] <= 1'b0;
    end
    run(2);
    require(hl_link_up == '1, "link not up two cycles after the last bank");
    expect_read(ADDR_STATUS, 32'h0000_0003, "STATUS with port 0 ready seen");
    require(cfg_if.cfg.traffic_enable == 1'b0, "traffic enabled with one host port ready");
    run(20);
    hl_host_ready[1] <= 1'b1;
    @(posedge clk);
    hl_host_ready[1] <= 1'b0;
    run(1);
    require(cfg_if.cfg.traffic_enable == 1'b0, "traffic enabled too early");
    run(1);
    require(cfg_if.cfg.traffic_enable == 1'b1, "traffic not enabled after both ports");
    expect_read(ADDR_STATUS, 32'h0000_000F, "STATUS when traffic is enabled");
    run(50);
    require(cfg_if.cfg.traffic_enable == 1'b1, "traffic enable not sticky");

    // Ready before link up is remembered too
    apply_reset(2);
    init_done_drive <= '0;
    hl_host_ready   <= '1;
    run(10);
    hl_host_ready <= '0;
    require(cfg_if.cfg.traffic_enable == 1'b0, "traffic enabled before init done");
    init_done_drive <= '1;
    run(2);
    require(cfg_if.cfg.traffic_enable == 1'b0, "traffic enabled one cycle early");
    run(1);
    require(cfg_if.cfg.traffic_enable == 1'b1, "traffic not enabled after init done");
  endtask

  // Fault queue model: 16 entries, the faults reported in one cycle enter in
  // the next cycle in source order while there is room, drops set the
  // overflow flag
  bit fault_traffic;
  int unsigned fault_burst;
  bit overflow_clear_collision;
  int unsigned fault_percent;
  logic [NUM_FAULT_SOURCES-1:0] fault_source_mask;
  akm_fault_t model_queue[$];
  bit model_refusal[$];
  bit refusal_captured;
  akm_fault_t refusal_fault;
  bit model_overflow;
  int unsigned faults_sent;
  int unsigned faults_dropped;
  int unsigned markers_seen;
  bit tier_kinds;
  bit flip_kinds;
  bit marker_next[NUM_FAULT_SOURCES];
  logic [NUM_FAULT_SOURCES-1:0] fault_valid_captured;
  akm_fault_t fault_captured[NUM_FAULT_SOURCES];

  function automatic akm_fault_t random_fault(int unsigned source);
    akm_fault_t f;
    f.kind   = akm_fault_e'($urandom_range(9, 1));
    if (tier_kinds && (source == FSRC_MIG)) begin
      f.kind = flip_kinds ? FLT_FLIP_ERR : FLT_COPY_ERR;
    end else if (flip_kinds && (source >= FSRC_BANK0) && (source < FSRC_BANK0 + NUM_BANKS)) begin
      f.kind = FLT_HOST_BIAS;
    end else if (tier_kinds && (source == FSRC_FRAME)) begin
      f.kind = FLT_FRAME_ERR;
    end
    f.source = FAULT_SRC_W'(source);
    f.tenant = TENANT_W'($urandom_range(15));
    f.line   = $urandom;
    return f;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_queue.delete();
      model_refusal.delete();
      refusal_captured = 1'b0;
      model_overflow = 1'b0;
      fault_valid_drive <= '0;
      fault_valid_captured = '0;
    end else begin
      int unsigned taken;
      int unsigned size_before;
      bit dropped;
      bit apb_write_done;

      apb_write_done = apb_psel && apb_penable && apb_pready && apb_pwrite;
      dropped = 1'b0;

      // Room is what the queue had before this cycle's pop; faults of one
      // cycle enter in source order
      size_before = model_queue.size();
      if (apb_write_done && apb_paddr == ADDR_FAULT_POP && size_before > 0) begin
        void'(model_queue.pop_front());
        void'(model_refusal.pop_front());
      end
      taken = 0;
      for (int i = 0; i < int'(NUM_FAULT_SOURCES); i++) begin
        if (fault_valid_captured[i] && (fault_captured[i].kind == FLT_NONE)) begin
          // A source's report of a fault it had to drop
          dropped = 1'b1;
          markers_seen++;
        end else if (fault_valid_captured[i]) begin
          if (size_before + taken < FAULT_DEPTH) begin
            model_queue.push_back(fault_captured[i]);
            model_refusal.push_back(1'b0);
            taken++;
          end else begin
            dropped = 1'b1;
            faults_dropped++;
          end
        end
      end

      // A refused write enters after the sixteen sources of its cycle
      if (refusal_captured) begin
        if (size_before + taken < FAULT_DEPTH) begin
          model_queue.push_back(refusal_fault);
          model_refusal.push_back(1'b1);
          taken++;
        end else begin
          dropped = 1'b1;
          faults_dropped++;
        end
      end
      refusal_captured = apb_write_done && apb_pslverr && is_mapped(apb_paddr);
      refusal_fault = '{
          kind: FLT_CFG_REFUSED,
          source: '0,
          tenant: (apb_paddr[15:10] == 6'b000100) ? apb_paddr[9:6] : '0,
          line: LINE_ADDR_W'(apb_paddr)
      };

      if (dropped && apb_write_done && apb_paddr == ADDR_INT_STATUS && apb_pwdata[2]) begin
        overflow_clear_collision = 1'b1;
      end
      if (dropped) begin
        model_overflow = 1'b1;
      end else if (apb_write_done && apb_paddr == ADDR_INT_STATUS && apb_pwdata[2]) begin
        model_overflow = 1'b0;
      end

      for (int i = 0; i < int'(NUM_FAULT_SOURCES); i++) begin
        fault_valid_captured[i] = fault_valid_seen[i];
        fault_captured[i] = fault_seen[i];
      end

      // Next cycle's faults; a burst lasts an exact number of cycles
      for (int i = 0; i < int'(NUM_FAULT_SOURCES); i++) begin
        bit send;
        send = (fault_traffic || fault_burst != 0) && fault_source_mask[i] &&
            ($urandom_range(99) < fault_percent);
        fault_valid_drive[i] <= send || marker_next[i];
        if (marker_next[i]) begin
          fault_drive[i] <= '{kind: FLT_NONE, source: FAULT_SRC_W'(i), tenant: '0, line: '0};
          marker_next[i] = 1'b0;
        end else if (send) begin
          fault_drive[i] <= random_fault(i);
          faults_sent++;
        end
      end
      if (fault_burst != 0) begin
        fault_burst--;
      end
    end
  end

  // Refill strobes: every write of a bucket register raises its tenant's
  // strobe in the cycle after the access phase, for one cycle, whatever the
  // value, and nothing else raises one
  logic [NUM_TENANTS-1:0] ingress_refill_due;
  logic [NUM_TENANTS-1:0] mig_refill_due;
  int unsigned refills_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      ingress_refill_due <= '0;
      mig_refill_due <= '0;
    end else begin
      logic [NUM_TENANTS-1:0] ingress_seen;
      logic [NUM_TENANTS-1:0] mig_seen;
      bit bucket_write;
      for (int t = 0; t < int'(NUM_TENANTS); t++) begin
        ingress_seen[t] = cfg_if.cfg.ingress_rate[t].refill;
        mig_seen[t] = cfg_if.cfg.mig_rate[t].refill;
      end
      require(ingress_seen == ingress_refill_due, $sformatf(
              "ingress refill strobes %h, expected %h", ingress_seen, ingress_refill_due));
      require(mig_seen == mig_refill_due, $sformatf(
              "migration refill strobes %h, expected %h", mig_seen, mig_refill_due));
      refills_checked += $countones(ingress_refill_due) + $countones(mig_refill_due);

      bucket_write = apb_psel && apb_penable && apb_pready && apb_pwrite
          && (apb_paddr[15:10] == 6'b000100);
      ingress_refill_due <= '0;
      mig_refill_due <= '0;
      if (bucket_write && (apb_paddr[5:0] == 6'h30 || apb_paddr[5:0] == 6'h34)) begin
        ingress_refill_due[apb_paddr[9:6]] <= 1'b1;
      end
      if (bucket_write && (apb_paddr[5:0] == 6'h38 || apb_paddr[5:0] == 6'h3C)) begin
        mig_refill_due[apb_paddr[9:6]] <= 1'b1;
      end
    end
  end

  function automatic logic [31:0] info_of(akm_fault_t f, bit refusal = 1'b0);
    logic [31:0] info;
    info = '0;
    info[31] = 1'b1;
    info[19:16] = f.tenant;
    info[12:8] = refusal ? 5'd16 : {1'b0, f.source};
    info[3:0] = f.kind;
    return info;
  endfunction

  // Stop the faults and let the last ones land
  task automatic settle_faults();
    fault_traffic = 1'b0;
    run(NUM_FAULT_SOURCES + 4);
  endtask

  task automatic check_and_empty_queue(input string when);
    logic [31:0] rdata;
    expect_read(ADDR_FAULT_COUNT, 32'(model_queue.size()), {when, ": FAULT_COUNT"});
    expect_read(ADDR_INT_STATUS, {29'b0, model_overflow, 1'b0, model_queue.size() != 0}, {
                when, ": INT_STATUS"});
    while (model_queue.size() != 0) begin
      expect_read(ADDR_FAULT_INFO, info_of(model_queue[0], model_refusal[0]), {when, ": FAULT_INFO"});
      expect_read(ADDR_FAULT_LINE, model_queue[0].line, {when, ": FAULT_LINE"});
      apb_write(ADDR_FAULT_POP, $urandom);
    end
    expect_read(ADDR_FAULT_COUNT, 32'h0, {when, ": FAULT_COUNT when empty"});
    expect_read(ADDR_FAULT_INFO, 32'h0, {when, ": FAULT_INFO when empty"});
    apb_write(ADDR_FAULT_POP, 0);
    apb_read(ADDR_FAULT_COUNT, rdata);
    require(rdata == 0, {when, ": pop of an empty queue changed the count"});
  endtask

  task automatic test_faults();
    // One source, in order
    fault_source_mask = 14'b00_0000_0000_1000;
    fault_percent = 30;
    fault_traffic = 1'b1;
    while (faults_sent < 10) begin
      run(1);
    end
    settle_faults();
    require(model_queue.size() == 10, "ten faults from one source not all queued");
    apb_write(ADDR_INT_ENABLE, 32'h1);
    run(2);
    require(irq == 1'b1, "no interrupt with faults queued");
    check_and_empty_queue("single source");
    run(2);
    require(irq == 1'b0, "interrupt stays after the queue emptied");

    // Every source in the same cycle
    fault_source_mask = '1;
    fault_percent = 100;
    fault_burst = 1;
    settle_faults();
    require(model_queue.size() == NUM_FAULT_SOURCES, "simultaneous faults not all queued");
    check_and_empty_queue("all sources at once");

    // Random bursts with pops during traffic
    for (int round = 0; round < 30; round++) begin
      fault_percent = $urandom_range(15, 1);
      fault_source_mask = NUM_FAULT_SOURCES'($urandom);
      fault_traffic = 1'b1;
      for (int i = 0; i < 6; i++) begin
        run($urandom_range(8));
        apb_write(ADDR_FAULT_POP, 0);
      end
      settle_faults();
      check_and_empty_queue($sformatf("round %0d", round));
      apb_write(ADDR_INT_STATUS, 32'h4);
      model_overflow = 1'b0;
    end
    $display("faults: %0d sent, %0d dropped by a full queue", faults_sent,
             faults_dropped);
  endtask

  task automatic test_fault_overflow();
    logic [31:0] rdata;
    apb_write(ADDR_INT_ENABLE, 32'h4);

    // Every source faulting for twenty cycles fills the queue
    fault_source_mask = '1;
    fault_percent = 100;
    fault_burst = 20;
    run(21);
    settle_faults();
    require(model_queue.size() == FAULT_DEPTH, "queue not full");
    require(model_overflow, "model saw no overflow");
    run(2);
    require(irq == 1'b1, "no overflow interrupt");
    expect_read(ADDR_FAULT_COUNT, 32'd16, "FAULT_COUNT when full");
    expect_read(ADDR_INT_STATUS, 32'h5, "INT_STATUS when full");

    // A clear while faults keep overflowing leaves the flag set
    fault_traffic = 1'b1;
    apb_write(ADDR_INT_STATUS, 32'h4);
    settle_faults();
    require(model_overflow, "overflow lost to a clear in the same cycle");
    expect_read(ADDR_INT_STATUS, {29'b0, model_overflow, 2'b01}, "INT_STATUS after clear");
    apb_write(ADDR_INT_STATUS, 32'h4);
    model_overflow = 1'b0;
    run(2);
    require(irq == 1'b0, "overflow interrupt after clear");
    expect_read(ADDR_INT_STATUS, 32'h1, "INT_STATUS after a quiet clear");
    check_and_empty_queue("after overflow");

    // Every source faulting every cycle overruns the queue while it is popped
    fault_source_mask = '1;
    fault_percent = 100;
    fault_traffic = 1'b1;
    run(3);
    for (int i = 0; i < 16; i++) begin
      apb_write(ADDR_FAULT_POP, 0);
    end
    settle_faults();
    require(faults_dropped > 0, "no fault was dropped by the full queue");
    check_and_empty_queue("after drops under pops");
    apb_read(ADDR_INT_STATUS, rdata);
    require(rdata[2] == 1'b1, "drops under pops did not set overflow");

    // One drop landing in the very cycle of a clear keeps the flag set
    for (int delay = 0; delay < 5; delay++) begin
      fault_source_mask = '1;
      fault_percent = 100;
      fault_burst = 1;
      settle_faults();
      fault_source_mask = 14'b11;
      fault_burst = 1;
      settle_faults();
      apb_write(ADDR_INT_STATUS, 32'h4);
      run(2);
      require(model_queue.size() == FAULT_DEPTH && !model_overflow, "queue not full and quiet");
      fault_source_mask = 14'b1;
      fork
        apb_write(ADDR_INT_STATUS, 32'h4);
        begin
          repeat (delay) @(posedge clk);
          fault_burst = 1;
        end
      join
      settle_faults();
      expect_read(ADDR_INT_STATUS, {29'b0, model_overflow, 2'b01}, $sformatf(
                  "INT_STATUS after a drop %0d cycles into a clear", delay));
      check_and_empty_queue("after a drop during a clear");
      apb_write(ADDR_INT_STATUS, 32'h4);
    end
    require(overflow_clear_collision, "no drop landed in the cycle of a clear");
  endtask

  // Tiering counter model: every event driven is counted once, two drops in
  // one cycle count two
  bit tier_traffic;
  int unsigned tier_percent;
  logic [31:0] model_tier[2 * NUM_TENANTS + 2];
  int unsigned double_drops;

  function automatic logic [15:0] tier_counter_addr(int unsigned index);
    if (index < NUM_TENANTS) begin
      return tenant_addr(index, 'h18);
    end else if (index < 2 * NUM_TENANTS) begin
      return tenant_addr(index - NUM_TENANTS, 'h1C);
    end else if (index == 2 * NUM_TENANTS) begin
      return ADDR_DROPPED_CANDIDATES;
    end
    return ADDR_UNTRACKED;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (model_tier[index]) begin
        model_tier[index] = '0;
      end
      untracked_drive <= '0;
      hot_dropped_drive <= '0;
      mig_dropped_drive <= 1'b0;
      promoted_drive <= 1'b0;
      demoted_drive <= 1'b0;
      promoted_tenant_drive <= '0;
      demoted_tenant_drive <= '0;
    end else begin
      if (promoted_drive) begin
        model_tier[promoted_tenant_drive]++;
      end
      if (demoted_drive) begin
        model_tier[NUM_TENANTS+demoted_tenant_drive]++;
      end
      model_tier[2*NUM_TENANTS] += 32'(hot_dropped_drive) + 32'(mig_dropped_drive);
      model_tier[2*NUM_TENANTS+1] += 32'(untracked_drive);
      if ((hot_dropped_drive != '0) && mig_dropped_drive) begin
        double_drops++;
      end

      promoted_drive <= tier_traffic && ($urandom_range(99) < tier_percent);
      demoted_drive <= tier_traffic && ($urandom_range(99) < tier_percent);
      promoted_tenant_drive <= TENANT_W'($urandom);
      demoted_tenant_drive <= TENANT_W'($urandom);
      hot_dropped_drive <= tier_traffic && ($urandom_range(99) < tier_percent) ? 3'($urandom_range(4, 1)) : '0;
      mig_dropped_drive <= tier_traffic && ($urandom_range(99) < tier_percent);
      untracked_drive <= tier_traffic && ($urandom_range(99) < tier_percent) ? 3'($urandom) : '0;
    end
  end

  task automatic check_tier_counters(input string when);
    for (int index = 0; index < 2 * int'(NUM_TENANTS) + 2; index++) begin
      expect_read(tier_counter_addr(index), model_tier[index], $sformatf(
                  "%s: tiering counter %0d", when, index));
    end
  endtask

  task automatic settle_tier();
    tier_traffic = 1'b0;
    run(6);
  endtask

  task automatic test_tier_counters();
    // Events at random, with both drop sources often in the same cycle
    tier_percent = 60;
    tier_traffic = 1'b1;
    run(3000);
    settle_tier();
    require(double_drops > 100, "too few cycles with two drops");
    check_tier_counters("after random events");

    // A write sets the value, and later events count on top of it
    for (int index = 0; index < 2 * int'(NUM_TENANTS) + 2; index++) begin
      logic [31:0] value;
      value = $urandom;
      apb_write(tier_counter_addr(index), value);
      model_tier[index] = value;
    end
    check_tier_counters("after writes");
    tier_traffic = 1'b1;
    run(500);
    settle_tier();
    check_tier_counters("after writes and events");

    // Carries between the halves and the wrap at 2^32
    for (int index = 0; index < 2 * int'(NUM_TENANTS) + 2; index++) begin
      logic [31:0] value;
      value = ($urandom_range(1) == 0) ? 32'hFFFF_FFF0 : 32'h0000_FFF8;
      apb_write(tier_counter_addr(index), value);
      model_tier[index] = value;
    end
    tier_percent = 90;
    tier_traffic = 1'b1;
    run(400);
    settle_tier();
    check_tier_counters("across carries and the wrap");
    $display("tier_counters: %0d cycles with two drops", double_drops);
  endtask

  // Allocator status and the tiering fields of the configuration
  task automatic test_tier_regs();
    build_register_model();
    for (int round = 0; round < 20; round++) begin
      logic [22:0] frames;
      logic done;
      frames = 23'($urandom);
      done = 1'($urandom);
      free_frames_drive <= frames;
      rebuild_done_drive <= done;
      run(3);
      expect_read(ADDR_ALLOC_STATUS, {done, 8'b0, frames}, "ALLOC_STATUS");
    end
    apb_write(ADDR_FLIP_PAGE, 32'hFFFF_FFFF);
    model_value[ADDR_FLIP_PAGE] = 32'h03FF_FFFF;
    expect_read(ADDR_FLIP_CMD, 32'h0, "FLIP_CMD reads zero");
    apb_write(ADDR_TIER_CTRL, 32'hFFFF_FFFF);
    model_value[ADDR_TIER_CTRL] = 32'h3;
    apb_write(ADDR_EPOCH_CYCLES, 32'hFFFF_FFFF);
    model_value[ADDR_EPOCH_CYCLES] = 32'h00FF_FFFF;
    apb_write(ADDR_FREE_WATERMARK, 32'hFFFF_FFFF);
    model_value[ADDR_FREE_WATERMARK] = 32'h007F_FFFF;
    check_all_rw("after tiering writes");
    check_cfg("after tiering writes");
  endtask

  // All 16 sources in one cycle, the migration engine and frame allocator
  // with their own fault types, and in every other round FLIP_ERR from the
  // migration engine beside HOST_BIAS from every bank
  task automatic test_faults16();
    tier_kinds = 1'b1;
    for (int round = 0; round < 8; round++) begin
      flip_kinds = round[0];
      fault_source_mask = '1;
      fault_percent = 100;
      fault_burst = 1;
      settle_faults();
      require(model_queue.size() == NUM_FAULT_SOURCES, "sixteen faults of one cycle not queued");
      for (int i = 0; i < int'(NUM_FAULT_SOURCES); i++) begin
        require(int'(model_queue[i].source) == i, "model queue out of source order");
      end
      require(model_queue[15].kind == FLT_FRAME_ERR, "no FRAME_ERR from source 15");
      begin
        akm_fault_e expected_kind;
        expected_kind = flip_kinds ? FLT_FLIP_ERR : FLT_COPY_ERR;
        require(model_queue[14].kind == expected_kind, "wrong fault type from source 14");
      end
      for (int b = 4; b < 8; b++) begin
        akm_fault_e kind;
        kind = model_queue[b].kind;
        require(!flip_kinds || kind == FLT_HOST_BIAS, "no HOST_BIAS from a bank");
      end
      check_and_empty_queue($sformatf("sixteen sources, round %0d", round));
      expect_read(ADDR_INT_STATUS, 32'h0, "no overflow from exactly sixteen faults");
    end
  endtask

  // A source's report of a dropped fault sets FAULT_OVERFLOW and takes no entry
  task automatic test_host_overflow();
    apb_write(ADDR_INT_ENABLE, 32'h4);
    marker_next[FSRC_HOST] = 1'b1;
    settle_faults();
    require(model_overflow, "model saw no overflow");
    expect_read(ADDR_FAULT_COUNT, 32'h0, "FAULT_COUNT after an overflow report");
    expect_read(ADDR_INT_STATUS, 32'h4, "INT_STATUS after an overflow report");
    require(irq == 1'b1, "no interrupt for an overflow report");
    apb_write(ADDR_INT_STATUS, 32'h4);
    model_overflow = 1'b0;
    run(2);
    require(irq == 1'b0, "interrupt after the clear");

    // With every other source reporting in the same cycle
    fault_source_mask = '1;
    fault_source_mask[FSRC_HOST] = 1'b0;
    fault_percent = 100;
    fault_burst = 1;
    marker_next[FSRC_HOST] = 1'b1;
    settle_faults();
    require(model_queue.size() == NUM_FAULT_SOURCES - 1, "faults lost beside an overflow report");
    check_and_empty_queue("beside an overflow report");
    require(markers_seen == 2, "overflow reports not seen");
    apb_write(ADDR_INT_STATUS, 32'h4);
    model_overflow = 1'b0;

    // The host agent's queue in front: eight reports in one cycle keep the
    // first four, drop the newest four and report the drop
    host_queue_on = 1'b1;
    for (int round = 0; round < 4; round++) begin
      akm_fault_t sent[HOST_INPUTS];
      int unsigned count;
      count = HOST_DEPTH + 1 + round;
      @(posedge clk);
      for (int i = 0; i < int'(HOST_INPUTS); i++) begin
        sent[i] = random_fault(FSRC_HOST);
        sent[i].kind = FLT_HOST_UNEXPECTED;
        host_report[i] <= sent[i];
        host_report_valid[i] <= (i < int'(count));
      end
      @(posedge clk);
      host_report_valid <= '0;
      run(12);
      require(model_overflow, $sformatf("no overflow after %0d host reports", count));
      require(model_queue.size() == HOST_DEPTH, $sformatf(
              "%0d host faults queued, expected %0d", model_queue.size(), HOST_DEPTH));
      for (int i = 0; i < int'(HOST_DEPTH) && i < model_queue.size(); i++) begin
        require(model_queue[i] == sent[i], $sformatf("host fault %0d out of order", i));
      end
      check_and_empty_queue($sformatf("after %0d host reports", count));
      expect_read(ADDR_INT_STATUS, 32'h4, "INT_STATUS after host drops");
      apb_write(ADDR_INT_STATUS, 32'h4);
      model_overflow = 1'b0;
    end

    // Four fit without a drop
    @(posedge clk);
    for (int i = 0; i < int'(HOST_INPUTS); i++) begin
      host_report[i] <= random_fault(FSRC_HOST);
      host_report_valid[i] <= (i < int'(HOST_DEPTH));
    end
    @(posedge clk);
    host_report_valid <= '0;
    run(12);
    require(!model_overflow, "overflow from four host reports");
    require(model_queue.size() == HOST_DEPTH, "four host reports not all queued");
    check_and_empty_queue("after four host reports");
    expect_read(ADDR_INT_STATUS, 32'h0, "INT_STATUS after four host reports");
    host_queue_on = 1'b0;
  endtask

  // Counter model: every event driven is counted once
  bit counter_traffic;
  int unsigned hit_percent;
  int unsigned miss_percent;
  int unsigned focus_tenant;
  int unsigned focus_percent;
  logic [31:0] model_hits[NUM_TENANTS];
  logic [31:0] model_misses[NUM_TENANTS];
  bit counter_traffic_was_on;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < int'(NUM_TENANTS); t++) begin
        model_hits[t]   = '0;
        model_misses[t] = '0;
      end
    end else if (counter_traffic) begin
      counter_traffic_was_on = 1'b1;
      for (int b = 0; b < int'(NUM_BANKS); b++) begin
        bit hit;
        bit miss;
        int unsigned tenant;
        hit = ($urandom_range(99) < hit_percent);
        miss = ($urandom_range(99) < miss_percent);
        tenant = ($urandom_range(99) < focus_percent) ? focus_tenant : $urandom_range(15);
        hit_drive[b] <= hit;
        miss_drive[b] <= miss;
        tenant_drive[b] <= TENANT_W'(tenant);
        model_hits[tenant] += 32'(hit);
        model_misses[tenant] += 32'(miss);
      end
    end else if (counter_traffic_was_on) begin
      counter_traffic_was_on = 1'b0;
      hit_drive  <= '0;
      miss_drive <= '0;
    end
  end

  task automatic check_counters(input string when);
    counter_traffic = 1'b0;
    run(4);
    for (int t = 0; t < int'(NUM_TENANTS); t++) begin
      expect_read(tenant_addr(t, 'h10), model_hits[t], $sformatf("%s: hits of %0d", when, t));
      expect_read(tenant_addr(t, 'h14), model_misses[t], $sformatf("%s: misses of %0d", when, t));
    end
  endtask

  task automatic test_counters();
    // Random events over all tenants
    hit_percent = 60;
    miss_percent = 30;
    focus_tenant = 3;
    focus_percent = 40;
    counter_traffic = 1'b1;
    run(5000);
    check_counters("random events");

    // Four banks hitting one tenant in every cycle
    hit_percent = 100;
    miss_percent = 100;
    focus_tenant = 9;
    focus_percent = 100;
    counter_traffic = 1'b1;
    run(1000);
    check_counters("four events per cycle");
    require(model_hits[9] >= 4000, "focus tenant missed events in the model");

    // Written values, wrap and carry into the upper half
    apb_write(tenant_addr(7, 'h10), 32'hFFFF_FFF0);
    model_hits[7] = 32'hFFFF_FFF0;
    apb_write(tenant_addr(7, 'h14), 32'h0000_FFF0);
    model_misses[7] = 32'h0000_FFF0;
    apb_write(tenant_addr(2, 'h10), 32'h1234_5678);
    model_hits[2] = 32'h1234_5678;
    check_counters("after writes");
    focus_tenant = 7;
    focus_percent = 100;
    counter_traffic = 1'b1;
    run(10);
    check_counters("across the wrap");
    hit_percent = 50;
    miss_percent = 50;
    focus_percent = 30;
    counter_traffic = 1'b1;
    run(3000);
    check_counters("random after writes");
  endtask

  // Exact timing: an event counts two cycles after the bank reports it, a
  // read shows the state of its setup cycle, and a write keeps the events of
  // its own and the previous cycle on top of the written value
  task automatic test_counter_timing();
    logic [31:0] rdata;
    for (int kind = 0; kind < 2; kind++) begin
      for (int delay = 0; delay < 6; delay++) begin
        logic [15:0] addr = tenant_addr(5, kind == 0 ? 'h10 : 'h14);
        logic [31:0] expected;
        apb_write(addr, 32'h0000_FFFE);
        run(3);
        tenant_drive <= {NUM_BANKS{TENANT_W'(5)}};
        if (kind == 0) begin
          hit_drive <= '1;
        end else begin
          miss_drive <= '1;
        end
        if (delay > 0) begin
          @(posedge clk);
          hit_drive  <= '0;
          miss_drive <= '0;
          repeat (delay - 1) @(posedge clk);
        end
        fork
          apb_read(addr, rdata);
          begin
            if (delay == 0) begin
              @(posedge clk);
              hit_drive  <= '0;
              miss_drive <= '0;
            end
          end
        join
        expected = (delay >= 2) ? 32'h0001_0002 : 32'h0000_FFFE;
        require(rdata == expected, $sformatf(
                "kind %0d read %0d cycles after the event: %h, expected %h",
                kind,
                delay,
                rdata,
                expected
                ));
        run(4);
        expect_read(addr, 32'h0001_0002, "counter after the event settled");
      end

      // Writes close to an event
      for (int delay = 0; delay < 3; delay++) begin
        logic [15:0] addr = tenant_addr(11, kind == 0 ? 'h10 : 'h14);
        logic [31:0] expected;
        apb_write(addr, 32'h0000_0100);
        run(3);
        tenant_drive <= {NUM_BANKS{TENANT_W'(11)}};
        if (kind == 0) begin
          hit_drive <= '1;
        end else begin
          miss_drive <= '1;
        end
        repeat (delay) @(posedge clk);
        fork
          apb_write(addr, 32'h0000_0200);
          begin
            if (delay == 0) begin
              @(posedge clk);
            end
            hit_drive  <= '0;
            miss_drive <= '0;
          end
        join
        run(4);
        expected = (delay == 0) ? 32'h0000_0204 : 32'h0000_0200;
        apb_read(addr, rdata);
        require(rdata == expected, $sformatf(
                "kind %0d write %0d cycles after the event: %h, expected %h",
                kind,
                delay,
                rdata,
                expected
                ));
      end
    end
  endtask

  // Expected probes of one flush, checked against the bank logs
  function automatic bit line_walk_expected(logic [31:0] lo, logic [31:0] hi);
    return hi >= lo && (longint'(hi) - longint'(lo) + 1) <= longint'(LINE_LIMIT);
  endfunction

  task automatic check_probes(input logic [31:0] lo, input logic [31:0] hi, input bit invalidate,
                              input string when);
    if (hi < lo) begin
      for (int b = 0; b < int'(NUM_BANKS); b++) begin
        require(probe_log[b].size() == 0, {when, ": probe for an empty range"});
      end
    end else if (line_walk_expected(lo, hi)) begin
      bit seen[logic [31:0]];
      longint total = 0;
      for (int b = 0; b < int'(NUM_BANKS); b++) begin
        foreach (probe_log[b][i]) begin
          akm_line_req_t probe = probe_log[b][i];
          require(probe.op == (invalidate ? OP_PRB_INV_LINE : OP_PRB_FLUSH_LINE), $sformatf(
                  "%s: line probe with op %0d", when, probe.op));
          require(probe.src == SRC_PROBE && probe.tenant == 0, {when, ": probe source or tenant"});
          require(probe.line >= lo && probe.line <= hi, $sformatf(
                  "%s: line %h outside the range", when, probe.line));
          require(bank_of(probe.line) == BANK_W'(b), $sformatf(
                  "%s: line %h sent to bank %0d", when, probe.line, b));
          require(!seen.exists(probe.line), $sformatf("%s: line %h probed twice", when, probe.line
                  ));
          seen[probe.line] = 1'b1;
          total++;
        end
      end
      require(total == longint'(hi) - longint'(lo) + 1, $sformatf(
              "%s: %0d line probes for %0d lines", when, total, longint'(hi) - longint'(lo) + 1));
    end else begin
      for (int b = 0; b < int'(NUM_BANKS); b++) begin
        bit seen[int unsigned];
        foreach (probe_log[b][i]) begin
          akm_line_req_t probe = probe_log[b][i];
          require(probe.op == (invalidate ? OP_PRB_INV_WAY : OP_PRB_FLUSH_WAY), $sformatf(
                  "%s: way probe with op %0d", when, probe.op));
          require(probe.src == SRC_PROBE && probe.tenant == 0, {when, ": probe source or tenant"});
          require(probe.line < WAY_STEPS, $sformatf(
                  "%s: way probe %h out of range", when, probe.line));
          require(!seen.exists(probe.line), $sformatf("%s: way probe %h twice", when, probe.line));
          seen[probe.line] = 1'b1;
        end
        require(probe_log[b].size() == WAY_STEPS, $sformatf(
                "%s: bank %0d got %0d way probes", when, b, probe_log[b].size()));
      end
    end
  endtask

  // Poll until the flush finishes; done must not show while a probe is open
  task automatic wait_flush(input string when);
    logic [31:0] status;
    logic [31:0] interrupts;
    int unsigned polls = 0;
    do begin
      apb_read(ADDR_INT_STATUS, interrupts);
      if (interrupts[1] && pending_dones() != 0) begin
        fail($sformatf("%s: FLUSH_DONE with %0d probes open", when, pending_dones()));
      end
      apb_read(ADDR_STATUS, status);
      polls++;
    end while (status[4] && polls < 100000);
    require(!status[4], {when, ": flush never finished"});
    require(pending_dones() == 0, {when, ": FLUSH_BUSY low with probes open"});
    run(1);
    expect_read(ADDR_INT_STATUS, 32'h2, {when, ": FLUSH_DONE"});
    apb_write(ADDR_INT_STATUS, 32'h2);
    expect_read(ADDR_INT_STATUS, 32'h0, {when, ": FLUSH_DONE cleared"});
  endtask

  task automatic run_flush(input logic [31:0] lo, input logic [31:0] hi, input bit invalidate,
                           input string when);
    clear_probe_logs();
    apb_write(ADDR_FLUSH_LO, lo);
    apb_write(ADDR_FLUSH_HI, hi);
    apb_write(ADDR_FLUSH_CMD, {30'b0, invalidate, 1'b1});
    wait_flush(when);
    check_probes(lo, hi, invalidate, when);
  endtask

  task automatic randomize_banks();
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      probe_ready_percent[b] = $urandom_range(100, 20);
    end
    done_min_delay = $urandom_range(5, 1);
    done_max_delay = $urandom_range(60, 5);
  endtask

  task automatic test_flush_line();
    logic [31:0] lo;
    randomize_banks();
    run_flush(5, 5, 1'b0, "single line");
    run_flush(6, 17, 1'b1, "unaligned ends");
    run_flush(100, 99, 1'b0, "empty range");
    run_flush(32'h0001_FFF0, 32'h0002_0030, 1'b0, "across a 2^17 line boundary");
    run_flush(32'hFFFF_FFF0, 32'hFFFF_FFFF, 1'b1, "top of the range");
    run_flush(32'h0000_1234, 32'h0000_1234 + LINE_LIMIT - 1, 1'b0, "exactly one cache of lines");
    for (int i = 0; i < 6; i++) begin
      randomize_banks();
      lo = $urandom;
      run_flush(lo, lo + $urandom_range(3000), 1'($urandom_range(1)), $sformatf(
                "random range %0d", i));
    end

    // START while busy is ignored, and the banks see the latched range
    randomize_banks();
    clear_probe_logs();
    apb_write(ADDR_FLUSH_LO, 32'h100);
    apb_write(ADDR_FLUSH_HI, 32'h900);
    apb_write(ADDR_FLUSH_CMD, 32'h1);
    run(20);
    apb_write(ADDR_FLUSH_LO, 32'h5000);
    apb_write(ADDR_FLUSH_HI, 32'h5008);
    require(cfg_if.cfg.flush_lo == 32'h100 && cfg_if.cfg.flush_hi == 32'h900,
            "configuration range changed during a flush");
    apb_write(ADDR_FLUSH_CMD, 32'h3);
    apb_write(ADDR_INT_ENABLE, 32'h2);
    wait_flush("second START while busy");
    check_probes(32'h100, 32'h900, 1'b0, "second START while busy");
    expect_read(ADDR_FLUSH_LO, 32'h5000, "FLUSH_LO written during a flush");
  endtask

  task automatic test_flush_way();
    logic [31:0] interrupts;
    randomize_banks();
    apb_write(ADDR_INT_ENABLE, 32'h2);
    clear_probe_logs();
    apb_write(ADDR_FLUSH_LO, 0);
    apb_write(ADDR_FLUSH_HI, LINE_LIMIT);
    apb_write(ADDR_FLUSH_CMD, 32'h1);
    while (!irq) begin
      run(1);
    end
    require(pending_dones() == 0, "interrupt before every probe was done");
    apb_read(ADDR_INT_STATUS, interrupts);
    require(interrupts == 32'h2, "FLUSH_DONE not set with the interrupt");
    apb_write(ADDR_INT_STATUS, 32'h2);
    check_probes(0, LINE_LIMIT, 1'b0, "one line more than the cache");
    randomize_banks();
    run_flush(32'h10, 32'hFFFF_FFFF, 1'b1, "whole range invalidate");
  endtask

  // A stalled bank holds up nobody else
  task automatic test_flush_stall();
    int unsigned expected[NUM_BANKS];
    int unsigned waited;
    bit others_done;
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      expected[b] = 0;
    end
    for (int unsigned line = 0; line < 4096; line++) begin
      expected[bank_of(32'(line))]++;
    end
    randomize_banks();
    probe_ready_percent[2] = 0;
    clear_probe_logs();
    apb_write(ADDR_FLUSH_LO, 0);
    apb_write(ADDR_FLUSH_HI, 4095);
    apb_write(ADDR_FLUSH_CMD, 32'h1);
    waited = 0;
    do begin
      run(10);
      waited += 10;
      others_done = 1'b1;
      for (int b = 0; b < int'(NUM_BANKS); b++) begin
        if (b != 2 && probe_log[b].size() != expected[b]) begin
          others_done = 1'b0;
        end
      end
    end while (!others_done && waited < 20000);
    require(others_done, "other banks did not finish while bank 2 stalled");
    require(probe_log[2].size() == 0, "stalled bank took a probe");
    expect_read(ADDR_STATUS, 32'h10, "STATUS busy while a bank stalls");
    probe_ready_percent[2] = 100;
    wait_flush("line walk with a stalled bank");
    check_probes(0, 4095, 1'b0, "line walk with a stalled bank");

    randomize_banks();
    probe_ready_percent[0] = 0;
    clear_probe_logs();
    apb_write(ADDR_FLUSH_LO, 0);
    apb_write(ADDR_FLUSH_HI, 32'hFFFF_FFFF);
    apb_write(ADDR_FLUSH_CMD, 32'h3);
    waited = 0;
    do begin
      run(100);
      waited += 100;
    end while (probe_log[1].size() + probe_log[2].size() + probe_log[3].size() < 3 * WAY_STEPS &&
               waited < 200000);
    require(probe_log[0].size() == 0, "stalled bank took a way probe");
    probe_ready_percent[0] = 100;
    wait_flush("way walk with a stalled bank");
    check_probes(0, 32'hFFFF_FFFF, 1'b1, "way walk with a stalled bank");
  endtask

  // Reset in mid-flush with faults and counters running, then an access in
  // the first cycle after reset
  task automatic test_reset();
    logic [31:0] rdata;
    randomize_banks();
    apb_write(ADDR_INT_ENABLE, 32'h7);
    apb_write(tenant_addr(4, 'h00), 32'h00F0);
    apb_write(ADDR_REMAP_BASE, 32'h55);
    hit_percent = 50;
    miss_percent = 50;
    focus_percent = 0;
    counter_traffic = 1'b1;
    fault_source_mask = '1;
    fault_percent = 5;
    fault_traffic = 1'b1;
    tier_percent = 30;
    tier_traffic = 1'b1;
    apb_write(ADDR_TIER_CTRL, 32'h3);
    apb_write(tenant_addr(9, 'h28), 32'h1234);
    apb_write(ADDR_FLUSH_LO, 0);
    apb_write(ADDR_FLUSH_HI, 32'hFFFF_FFFF);
    apb_write(ADDR_FLUSH_CMD, 32'h1);
    cmd_min_delay = 5000;
    cmd_max_delay = 5000;
    apb_write(ADDR_FLIP_PAGE, 32'h77);
    apb_write(ADDR_FLIP_CMD, 32'h3);
    start_drain(26'h123, 1'b1);
    run(2000);
    require(irq == 1'b1, "no interrupt before the reset");
    expect_read(ADDR_FLIP_STATUS, 32'h1, "FLIP_STATUS before the reset");
    require(drains_taken == 0, "drain taken while a flush runs");
    @(posedge clk);
    counter_traffic = 1'b0;
    fault_traffic   = 1'b0;
    tier_traffic    = 1'b0;
    apply_reset(3);
    apb_read(ADDR_ID, rdata);
    require(rdata == 32'h414B_4D01, "ID read in the first cycle after reset");
    expect_read(ADDR_STATUS, 32'h0, "STATUS after reset in mid-flush");
    check_reset_values("after reset in mid-flush");
    check_counters("after reset");
    check_tier_counters("after reset");
    run_flush(6, 17, 1'b0, "flush after reset");
    clear_probe_logs();
    start_drain(26'h3FF_0001, 1'b0);
    wait_drain(1, "drain after reset");
    split_flip_probes();
    check_drain_probes(26'h3FF_0001, 1'b0, "drain after reset");

    // Reset with a drain's probes out, then a drain from the first cycle
    done_min_delay = 30;
    done_max_delay = 90;
    start_drain(26'h0AB_CDEF, 1'b1);
    while (open_flip_probes == 0) begin
      run(1);
    end
    run(5);
    require(drains_done == 1 && open_flip_probes != 0, "drain not running at the reset");
    apply_reset(2);
    clear_probe_logs();
    #1;
    drain_page_drive <= 26'h155_5555;
    drain_to_device_drive <= 1'b1;
    drain_valid_drive <= 1'b1;
    wait_drain(2, "drain offered in the first cycle after reset");
    run(200);
    require(drains_done == 2, "drain_done from the drain cut by the reset");
    split_flip_probes();
    check_drain_probes(26'h155_5555, 1'b1, "drain offered in the first cycle after reset");
  endtask

  // Software flips: read-back, the command handshake, START while busy, and
  // DONE and ERROR from the flip's end until the next START
  task automatic test_flip_cmd();
    logic [31:0] rdata;
    build_register_model();
    expect_read(ADDR_FLIP_STATUS, 32'h0, "FLIP_STATUS after reset");
    for (int round = 0; round < 40; round++) begin
      logic [PAGE_W-1:0] page;
      bit to_device;
      logic [TENANT_W-1:0] tenant;
      int unsigned commands;
      int unsigned dones;
      int unsigned waited;
      bit ignored_start;

      cmd_ready_percent = $urandom_range(100, 10);
      cmd_min_delay = 30;
      cmd_max_delay = $urandom_range(120, 30);
      cmd_err_percent = 50;
      ignored_start = round[0];
      page = PAGE_W'({$urandom, $urandom});
      if (round == 1) begin
        page = '1;
      end
      to_device = 1'($urandom);
      tenant = TENANT_W'($urandom);
      commands = cmd_log.size();
      dones = cmd_dones;

      apb_write(ADDR_FLIP_PAGE, 32'(page) | 32'hFC00_0000);
      expect_read(ADDR_FLIP_PAGE, 32'(page), "FLIP_PAGE");
      apb_write(ADDR_FLIP_CMD, ($urandom & 32'hFFFF_FF0C) | {24'h0, tenant, 2'b00, to_device, 1'b1});
      expect_read(ADDR_FLIP_STATUS, 32'h1, "FLIP_STATUS after START");
      if (ignored_start) begin
        apb_write(ADDR_FLIP_PAGE, 32'(page ^ 1'b1));
        apb_write(ADDR_FLIP_CMD, {24'h0, ~tenant, 2'b0, !to_device, 1'b1});
        expect_read(ADDR_FLIP_PAGE, 32'(page ^ 1'b1), "FLIP_PAGE written while busy");
        expect_read(ADDR_FLIP_STATUS, 32'h1, "FLIP_STATUS after START while busy");
      end

      waited = 0;
      while (cmd_dones == dones && waited < 2000) begin
        run(1);
        waited++;
      end
      require(cmd_dones == dones + 1, "flip command never ended");
      run(2);
      require(cmd_log.size() == commands + 1, $sformatf(
              "%0d flip commands for one START", cmd_log.size() - commands));
      if (cmd_log.size() == commands + 1) begin
        flip_cmd_t command;
        command = cmd_log[commands];
        require(command.page == page && command.to_device == to_device
                && command.tenant == tenant, $sformatf(
                "flip command page %h dir %0d tenant %0d, expected %h %0d %0d",
                command.page, command.to_device, command.tenant, page, to_device, tenant));
      end
      expect_read(ADDR_FLIP_STATUS, {29'b0, last_cmd_err, 2'b10}, "FLIP_STATUS after the flip");
      run($urandom_range(20));
      expect_read(ADDR_FLIP_STATUS, {29'b0, last_cmd_err, 2'b10}, "FLIP_STATUS stays");
    end

    // A write without START changes nothing
    apb_write(ADDR_FLIP_CMD, 32'hFFFF_FFFE);
    run(10);
    apb_read(ADDR_FLIP_STATUS, rdata);
    require(rdata[0] == 1'b0, "FLIP_CMD without START started a flip");
    require(cmd_log.size() == 40, "flip command without START");
  endtask

  // Drains: helpers
  akm_line_req_t flip_log[NUM_BANKS][$];

  // Move the flip probes of the bank logs aside, leaving the flush probes
  function automatic void split_flip_probes();
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      akm_line_req_t kept[$];
      flip_log[b].delete();
      foreach (probe_log[b][i]) begin
        if (is_flip_op(probe_log[b][i].op)) begin
          flip_log[b].push_back(probe_log[b][i]);
        end else begin
          kept.push_back(probe_log[b][i]);
        end
      end
      probe_log[b] = kept;
    end
  endfunction

  task automatic check_drain_probes(input logic [PAGE_W-1:0] page, input bit to_device,
                                    input string when);
    bit seen[int unsigned];
    int unsigned total = 0;
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      foreach (flip_log[b][i]) begin
        akm_line_req_t probe = flip_log[b][i];
        require(probe.op == (to_device ? OP_PRB_FLIP_DEV : OP_PRB_FLIP_HOST), $sformatf(
                "%s: flip probe with op %0d", when, probe.op));
        require(probe.src == SRC_PROBE && probe.tenant == 0, {when, ": probe source or tenant"});
        require(probe.line[LINE_ADDR_W-1:LINE_IN_PAGE_W] == page, $sformatf(
                "%s: line %h is not in page %h", when, probe.line, page));
        require(bank_of(probe.line) == BANK_W'(b), $sformatf(
                "%s: line %h sent to bank %0d", when, probe.line, b));
        require(!seen.exists(int'(probe.line[LINE_IN_PAGE_W-1:0])), $sformatf(
                "%s: line %h probed twice", when, probe.line));
        seen[int'(probe.line[LINE_IN_PAGE_W-1:0])] = 1'b1;
        total++;
      end
    end
    require(total == LINES_PER_PAGE, $sformatf("%s: %0d flip probes", when, total));
  endtask

  task automatic start_drain(input logic [PAGE_W-1:0] page, input bit to_device);
    #1;
    drain_page_drive <= page;
    drain_to_device_drive <= to_device;
    drain_valid_drive <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_drain(input int unsigned count, input string when);
    int unsigned waited = 0;
    while (drains_done < count && waited < 50000) begin
      run(1);
      waited++;
    end
    require(drains_done == count, $sformatf("%s: %0d drains done, expected %0d", when,
                                            drains_done, count));
  endtask

  // Drain of one page: all 64 lines, each to its bank with the flip op, and
  // drain_done once after the last probe_done
  task automatic test_flip_drain();
    logic [31:0] status;
    for (int round = 0; round < 24; round++) begin
      logic [PAGE_W-1:0] page;
      bit to_device;
      randomize_banks();
      if (round == 3) begin
        probe_ready_percent[1] = 3;
      end
      page = PAGE_W'({$urandom, $urandom});
      if (round == 0) begin
        page = '0;
      end else if (round == 1) begin
        page = '1;
      end
      to_device = 1'($urandom);
      clear_probe_logs();
      start_drain(page, to_device);
      apb_read(ADDR_STATUS, status);
      require(status[4] == 1'b0, "FLUSH_BUSY during a drain");
      wait_drain(round + 1, $sformatf("drain %0d", round));
      require(drains_taken == round + 1, "drain not taken once");
      require(open_flip_probes == 0, "drain done with probes open");
      split_flip_probes();
      for (int b = 0; b < int'(NUM_BANKS); b++) begin
        require(probe_log[b].size() == 0, "flush probe during a drain");
      end
      check_drain_probes(page, to_device, $sformatf("drain %0d", round));
    end
    run(100);
    require(drains_done == 24, "extra drain_done");
    expect_read(ADDR_INT_STATUS, 32'h0, "FLUSH_DONE after drains");
  endtask

  // A drain asked for while a flush runs waits for it, and a flush started
  // while a drain runs waits and shows FLUSH_BUSY
  task automatic test_drain_after_flush();
    int unsigned target;
    apb_write(ADDR_INT_ENABLE, 32'h2);
    for (int round = 0; round < 6; round++) begin
      logic [31:0] lo;
      logic [31:0] hi;
      logic [PAGE_W-1:0] page;
      bit to_device;
      randomize_banks();
      clear_probe_logs();
      lo = $urandom;
      hi = lo + $urandom_range(4000, 200);
      if (round == 5) begin
        lo = 0;
        hi = LINE_LIMIT;
      end
      page = PAGE_W'({$urandom, $urandom});
      to_device = 1'($urandom);
      apb_write(ADDR_FLUSH_LO, lo);
      apb_write(ADDR_FLUSH_HI, hi);
      apb_write(ADDR_FLUSH_CMD, {30'b0, round[1], 1'b1});
      run($urandom_range(20));
      expect_read(ADDR_STATUS, 32'h10, "FLUSH_BUSY before the drain is asked for");
      target = drains_done + 1;
      start_drain(page, to_device);
      wait_flush($sformatf("flush %0d ahead of a drain", round));
      wait_drain(target, $sformatf("drain %0d behind a flush", round));
      // The drain is taken in the cycle after the engine goes idle, and irq
      // rises two cycles later. Allow one more, because the monitors may read
      // the cycle count before or after it steps.
      require(drain_taken_cycle + 3 >= irq_rise_cycle, "drain taken before the flush ended");
      require(drain_taken_cycle > last_flush_probe_cycle, "flush probe after the drain was taken");
      require(first_flip_probe_cycle > first_flush_probe_cycle, "drain probes ahead of the flush");
      split_flip_probes();
      check_probes(lo, hi, round[1], $sformatf("flush %0d ahead of a drain", round));
      check_drain_probes(page, to_device, $sformatf("drain %0d behind a flush", round));
    end
  endtask

  // In rounds of kind 1 a second drain is asked for after the START, while
  // the first drain still runs, and must wait behind the flush. In rounds of
  // kind 2 it is asked for before the START and must run ahead of it.
  task automatic test_flush_after_drain();
    logic [31:0] status;
    apb_write(ADDR_INT_ENABLE, 32'h2);
    for (int round = 0; round < 9; round++) begin
      logic [31:0] lo;
      logic [31:0] hi;
      logic [PAGE_W-1:0] page;
      logic [PAGE_W-1:0] second_page;
      bit to_device;
      int unsigned kind;
      int unsigned first_target;
      kind = round % 3;
      randomize_banks();
      done_min_delay = 20;
      done_max_delay = 80;
      clear_probe_logs();
      lo = $urandom;
      hi = lo + $urandom_range(300);
      if (round == 8) begin
        hi = lo + LINE_LIMIT + 1;
      end
      page = PAGE_W'({$urandom, $urandom});
      second_page = page + 1'b1;
      to_device = 1'($urandom);
      first_target = drains_done + 1;
      start_drain(page, to_device);
      while (drains_taken == drains_done) begin
        run(1);
      end
      if (kind == 2) begin
        start_drain(second_page, !to_device);
      end
      apb_write(ADDR_FLUSH_LO, lo);
      apb_write(ADDR_FLUSH_HI, hi);
      apb_write(ADDR_FLUSH_CMD, {30'b0, round[0], 1'b1});
      require(drains_done < first_target, "drain ended before the flush was started");
      if (kind == 1) begin
        start_drain(second_page, !to_device);
      end
      apb_read(ADDR_STATUS, status);
      require(status[4] == 1'b1, "FLUSH_BUSY low for a flush waiting on a drain");
      require(cfg_if.cfg.flush_lo == lo && cfg_if.cfg.flush_hi == hi,
              "configuration range not latched by a waiting START");

      // A second START while the flush waits is ignored
      apb_write(ADDR_FLUSH_LO, lo + 7);
      apb_write(ADDR_FLUSH_CMD, {30'b0, !round[0], 1'b1});
      require(cfg_if.cfg.flush_lo == lo, "START of a waiting flush not ignored");

      wait_flush($sformatf("flush %0d behind a drain", round));
      wait_drain(first_target + ((kind == 0) ? 0 : 1), $sformatf("drains of round %0d", round));
      require(first_flush_probe_cycle > first_flip_probe_cycle,
              "flush probe before the first drain");
      if (kind == 1) begin
        // Taken in the cycle after the engine goes idle, irq two cycles later,
        // and one more for the order in which the monitors read the count
        require(drain_taken_cycle + 3 >= irq_rise_cycle,
                "second drain ran ahead of the waiting flush");
        require(drain_taken_cycle > last_flush_probe_cycle,
                "flush probe after the second drain was taken");
      end else if (kind == 2) begin
        require(first_flush_probe_cycle > drain_done_cycle,
                "waiting flush ran ahead of a drain asked for before it");
      end else begin
        require(first_flush_probe_cycle > drain_done_cycle, "flush probe before the drain ended");
      end
      split_flip_probes();
      check_probes(lo, hi, round[0], $sformatf("flush %0d behind a drain", round));
      if (kind == 0) begin
        check_drain_probes(page, to_device, $sformatf("drain %0d ahead of a flush", round));
      end else begin
        require(flip_log[0].size() + flip_log[1].size() + flip_log[2].size()
                + flip_log[3].size() == 2 * LINES_PER_PAGE, "two drains not 128 probes");
      end
    end
  endtask


  initial begin
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    cycle_limit = 300000;
    tier_traffic = 1'b0;
    tier_kinds = 1'b0;
    flip_kinds = 1'b0;
    tier_percent = 0;
    drain_page_drive = '0;
    drain_to_device_drive = 1'b0;
    irq_rise_cycle = 0;
    set_defaults();
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "regs_reset";
    end
    apply_reset(4);

    case (test_name)
      "regs_reset": test_regs_reset();
      "regs_rw": test_regs_rw();
      "regs_gaps": test_regs_gaps();
      "config_limits": test_config_limits();
      "bucket_refill": test_bucket_refill();
      "startup": test_startup();
      "faults": test_faults();
      "fault_overflow": test_fault_overflow();
      "counters": test_counters();
      "counter_timing": test_counter_timing();
      "flush_line": test_flush_line();
      "flush_way": test_flush_way();
      "flush_stall": test_flush_stall();
      "reset": test_reset();
      "tier_counters": test_tier_counters();
      "tier_regs": test_tier_regs();
      "faults16": test_faults16();
      "host_overflow": test_host_overflow();
      "flip_cmd": test_flip_cmd();
      "flip_drain": test_flip_drain();
      "drain_after_flush": test_drain_after_flush();
      "flush_after_drain": test_flush_after_drain();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
