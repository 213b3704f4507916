// Testbench of the device ingress ports and the request crossbar
module tb_ingress;
  import akm_pkg::*;
  import tb_ingress_pkg::*;

  localparam int unsigned THROUGHPUT_WARMUP = 2000;
  localparam int unsigned THROUGHPUT_WINDOW = 20000;
  localparam real THROUGHPUT_TARGET = 3.6;
  localparam int unsigned STALL_LIMIT = 5000;

  logic clk;
  logic rst_n;
  logic traffic_enable;
  string test_name;
  longint unsigned cycle_limit;
  logic enable_seen;
  int unsigned stalled_cycles;
  int unsigned first_cycle_taken;

  // Flat AXI4 ports, as at the top level
  logic [NUM_DEV_PORTS-1:0][AXI_ID_W-1:0] awid;
  logic [NUM_DEV_PORTS-1:0][AXI_ADDR_W-1:0] awaddr;
  logic [NUM_DEV_PORTS-1:0][AXI_LEN_W-1:0] awlen;
  logic [NUM_DEV_PORTS-1:0][2:0] awsize;
  logic [NUM_DEV_PORTS-1:0][1:0] awburst;
  logic [NUM_DEV_PORTS-1:0] awlock;
  logic [NUM_DEV_PORTS-1:0][AXI_USER_W-1:0] awuser;
  logic [NUM_DEV_PORTS-1:0] awvalid;
  logic [NUM_DEV_PORTS-1:0] awready;
  logic [NUM_DEV_PORTS-1:0][DATA_W-1:0] wdata;
  logic [NUM_DEV_PORTS-1:0][STRB_W-1:0] wstrb;
  logic [NUM_DEV_PORTS-1:0] wlast;
  logic [NUM_DEV_PORTS-1:0] wvalid;
  logic [NUM_DEV_PORTS-1:0] wready;
  logic [NUM_DEV_PORTS-1:0][AXI_ID_W-1:0] bid;
  logic [NUM_DEV_PORTS-1:0][1:0] bresp;
  logic [NUM_DEV_PORTS-1:0] bvalid;
  logic [NUM_DEV_PORTS-1:0] bready;
  logic [NUM_DEV_PORTS-1:0][AXI_ID_W-1:0] arid;
  logic [NUM_DEV_PORTS-1:0][AXI_ADDR_W-1:0] araddr;
  logic [NUM_DEV_PORTS-1:0][AXI_LEN_W-1:0] arlen;
  logic [NUM_DEV_PORTS-1:0][2:0] arsize;
  logic [NUM_DEV_PORTS-1:0][1:0] arburst;
  logic [NUM_DEV_PORTS-1:0] arlock;
  logic [NUM_DEV_PORTS-1:0][AXI_USER_W-1:0] aruser;
  logic [NUM_DEV_PORTS-1:0] arvalid;
  logic [NUM_DEV_PORTS-1:0] arready;
  logic [NUM_DEV_PORTS-1:0][AXI_ID_W-1:0] rid;
  logic [NUM_DEV_PORTS-1:0][DATA_W-1:0] rdata;
  logic [NUM_DEV_PORTS-1:0][1:0] rresp;
  logic [NUM_DEV_PORTS-1:0] rlast;
  logic [NUM_DEV_PORTS-1:0] rvalid;
  logic [NUM_DEV_PORTS-1:0] rready;

  akm_cfg_if cfg_if ();
  akm_line_req_if port_req[NUM_DEV_PORTS] ();
  akm_line_req_if regulated_req[NUM_DEV_PORTS] ();
  akm_line_req_if host_req[NUM_BANKS] ();
  akm_line_req_if probe_req[NUM_BANKS] ();
  akm_line_req_if bank_req[NUM_BANKS] ();
  akm_bank_hold_if bank_hold[NUM_BANKS] ();
  akm_dev_rsp_if bank_rsp[NUM_BANKS] ();
  akm_fault_if fault_if[NUM_DEV_PORTS] ();

  always_comb begin
    cfg_if.cfg = '0;
    cfg_if.cfg.traffic_enable = traffic_enable;
  end

  // Ports and their masters
  for (genvar p = 0; p < NUM_DEV_PORTS; p++) begin : g_port
    akm_ingress #(
        .PORT(p)
    ) u_ingress (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg_if),
        .s_axi_awid(awid[p]),
        .s_axi_awaddr(awaddr[p]),
        .s_axi_awlen(awlen[p]),
        .s_axi_awsize(awsize[p]),
        .s_axi_awburst(awburst[p]),
        .s_axi_awlock(awlock[p]),
        .s_axi_awcache(4'h3),
        .s_axi_awprot(3'h0),
        .s_axi_awqos(4'h0),
        .s_axi_awuser(awuser[p]),
        .s_axi_awvalid(awvalid[p]),
        .s_axi_awready(awready[p]),
        .s_axi_wdata(wdata[p]),
        .s_axi_wstrb(wstrb[p]),
        .s_axi_wlast(wlast[p]),
        .s_axi_wvalid(wvalid[p]),
        .s_axi_wready(wready[p]),
        .s_axi_bid(bid[p]),
        .s_axi_bresp(bresp[p]),
        .s_axi_bvalid(bvalid[p]),
        .s_axi_bready(bready[p]),
        .s_axi_arid(arid[p]),
        .s_axi_araddr(araddr[p]),
        .s_axi_arlen(arlen[p]),
        .s_axi_arsize(arsize[p]),
        .s_axi_arburst(arburst[p]),
        .s_axi_arlock(arlock[p]),
        .s_axi_arcache(4'h3),
        .s_axi_arprot(3'h0),
        .s_axi_arqos(4'h0),
        .s_axi_aruser(aruser[p]),
        .s_axi_arvalid(arvalid[p]),
        .s_axi_arready(arready[p]),
        .s_axi_rid(rid[p]),
        .s_axi_rdata(rdata[p]),
        .s_axi_rresp(rresp[p]),
        .s_axi_rlast(rlast[p]),
        .s_axi_rvalid(rvalid[p]),
        .s_axi_rready(rready[p]),
        .req(port_req[p]),
        .rsp(bank_rsp),
        .fault(fault_if[p])
    );

    tb_ingress_master #(
        .PORT(p)
    ) u_master (
        .clk(clk),
        .rst_n(rst_n),
        .awid(awid[p]),
        .awaddr(awaddr[p]),
        .awlen(awlen[p]),
        .awsize(awsize[p]),
        .awburst(awburst[p]),
        .awlock(awlock[p]),
        .awuser(awuser[p]),
        .awvalid(awvalid[p]),
        .awready(awready[p]),
        .wdata(wdata[p]),
        .wstrb(wstrb[p]),
        .wlast(wlast[p]),
        .wvalid(wvalid[p]),
        .wready(wready[p]),
        .bid(bid[p]),
        .bresp(bresp[p]),
        .bvalid(bvalid[p]),
        .bready(bready[p]),
        .arid(arid[p]),
        .araddr(araddr[p]),
        .arlen(arlen[p]),
        .arsize(arsize[p]),
        .arburst(arburst[p]),
        .arlock(arlock[p]),
        .aruser(aruser[p]),
        .arvalid(arvalid[p]),
        .arready(arready[p]),
        .rid(rid[p]),
        .rdata(rdata[p]),
        .rresp(rresp[p]),
        .rlast(rlast[p]),
        .rvalid(rvalid[p]),
        .rready(rready[p])
    );

    // Decode error faults, matched in any order within the port
    always @(posedge clk) begin
      if (rst_n && fault_if[p].valid) begin
        int found;
        found = -1;
        foreach (fault_expect[p][k]) begin
          if (found < 0 && fault_expect[p][k].tenant == fault_if[p].fault.tenant
              && fault_expect[p][k].line == fault_if[p].fault.line) begin
            found = k;
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "port %0d: unexpected fault tenant %0d line %h",
               p,
               fault_if[p].fault.tenant,
               fault_if[p].fault.line
               ));
        end else begin
          fault_expect[p].delete(found);
        end
        if (fault_if[p].fault.kind != FLT_DECERR
            || fault_if[p].fault.source != FSRC_INGRESS0 + FAULT_SRC_W'(p)) begin
          fail($sformatf(
               "port %0d: fault kind %0d source %0d",
               p,
               fault_if[p].fault.kind,
               fault_if[p].fault.source
               ));
        end
      end
    end
  end

  // Every tenant is unregulated here, as the configuration is zero
  akm_ingress_regulator u_regulator (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_if),
      .port_in(port_req),
      .port_out(regulated_req)
  );

  akm_req_xbar u_xbar (
      .clk(clk),
      .rst_n(rst_n),
      .port_req(regulated_req),
      .host_req(host_req),
      .probe_req(probe_req),
      .bank_req(bank_req),
      .bank_hold(bank_hold)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    tb_ingress_bank #(
        .BANK(b)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (bank_req[b]),
        .rsp  (bank_rsp[b]),
        .hold (bank_hold[b].hold)
    );

    assign bank_hold[b].probe_only = 1'b0;

    tb_ingress_side #(
        .BANK(b)
    ) u_side (
        .clk  (clk),
        .rst_n(rst_n),
        .host (host_req[b]),
        .probe(probe_req[b])
    );
  end

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_now++;
    if (cycle_now > cycle_limit) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle_now);
      $fatal(1, "watchdog");
    end
    if (!rst_n || all_idle() || ((rvalid & rready) != '0) || ((bvalid & bready) != '0)) begin
      stalled_cycles = 0;
    end else begin
      stalled_cycles++;
    end
    if (stalled_cycles > STALL_LIMIT) begin
      $display("ERROR: no R or B transfer for %0d cycles with work outstanding", stalled_cycles);
      $fatal(1, "watchdog");
    end
  end

  // Cycles in which a port ran out of write slots or of one reorder array
  longint unsigned write_slots_full_cycles;
  longint unsigned read_array_full_cycles;

  for (genvar p = 0; p < NUM_DEV_PORTS; p++) begin : g_occupancy
    always @(posedge clk) begin
      if (rst_n) begin
        if (!g_port[p].u_ingress.wslot_free_any) begin
          write_slots_full_cycles++;
        end
        if (g_port[p].u_ingress.rob_free_any != '1) begin
          read_array_full_cycles++;
        end
      end
    end
  end

  // Every address presented before traffic is enabled is taken in the first cycle
  always @(posedge clk) begin
    if (!rst_n || !traffic_enable) begin
      enable_seen <= 1'b0;
    end else if (!enable_seen) begin
      enable_seen <= 1'b1;
      for (int p = 0; p < int'(NUM_DEV_PORTS); p++) begin
        if ((arvalid[p] && !arready[p]) || (awvalid[p] && !awready[p])) begin
          fail($sformatf("port %0d: address not taken in the first enabled cycle", p));
        end
        first_cycle_taken += int'(arvalid[p] && arready[p]) + int'(awvalid[p] && awready[p]);
      end
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Reset, then enable traffic after a delay, as control does after init
  task automatic reset_block(int unsigned reset_cycles, int unsigned enable_delay);
    rst_n <= 1'b0;
    traffic_enable <= 1'b0;
    wait_cycles(reset_cycles);
    rst_n <= 1'b1;
    wait_cycles(enable_delay);
    traffic_enable <= 1'b1;
    @(posedge clk);
  endtask

  function automatic bit all_idle();
    for (int i = 0; i < int'(NUM_DEV_PORTS); i++) begin
      if (!master_idle[i] || !side_idle[i] || !bank_idle[i]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain();
    while (!all_idle()) begin
      @(posedge clk);
    end
    wait_cycles(20);
  endtask

  task automatic final_checks();
    for (int p = 0; p < int'(NUM_DEV_PORTS); p++) begin
      if (fault_expect[p].size() != 0) begin
        fail($sformatf("port %0d: %0d decode error faults never raised", p, fault_expect[p].size()
             ));
      end
      if (bank_requests[p] != expected_bank_requests[p]) begin
        fail($sformatf(
             "port %0d: %0d line requests reached the banks, expected %0d",
             p,
             bank_requests[p],
             expected_bank_requests[p]
             ));
      end
      $display("port %0d: %0d R beats, %0d line requests", p, r_beats[p], bank_requests[p]);
    end
  endtask

  function automatic void clear_counts();
    for (int p = 0; p < int'(NUM_DEV_PORTS); p++) begin
      bank_requests[p] = 0;
      expected_bank_requests[p] = 0;
      fault_expect[p].delete();
    end
  endfunction

  // Test setup
  function automatic void configure(string name);
    case (name)
      "smoke": begin
        bursts_per_port = 40;
        fixed_percent = 0;
        wrap_percent = 0;
        max_len = 0;
        long_percent = 0;
        full_line_incr = 1;
        ax_valid_percent = 100;
        w_valid_percent = 100;
        rready_percent = 100;
        bready_percent = 100;
        bank_ready_percent = 100;
        bank_slow_percent = 0;
        side_requests = 0;
      end
      "random_rw": begin
        bursts_per_port = 300;
        id_count = 16;
      end
      "all_bursts": begin
        bursts_per_port = 400;
        fixed_percent = 33;
        wrap_percent = 33;
        max_len = 31;
        long_percent = 5;
        id_count = 64;
      end
      "id_order": begin
        bursts_per_port = 300;
        write_percent = 30;
        id_count = 2;
        max_len = 7;
        bank_latency_max = 60;
        bank_slow_percent = 20;
        max_outstanding = 24;
        pool_pages = 16;
      end
      "id_fast": begin
        bursts_per_port = 1500;
        write_percent = 40;
        id_count = 2;
        full_line_incr = 1;
        single_percent = 80;
        max_len = 3;
        ax_valid_percent = 100;
        w_valid_percent = 100;
        rready_percent = 90;
        bready_percent = 90;
        bank_ready_percent = 100;
        bank_latency_min = 1;
        bank_latency_max = 4;
        bank_slow_percent = 0;
        max_outstanding = 16;
        pool_pages = 32;
      end
      "slots_full": begin
        // Short write bursts, so that 32 of them are in flight at once
        bursts_per_port = 500;
        write_percent = 70;
        id_count = 64;
        fixed_percent = 60;
        wrap_percent = 0;
        single_percent = 30;
        max_len = 15;
        write_max_len = 1;
        ax_valid_percent = 100;
        w_valid_percent = 100;
        rready_percent = 100;
        bready_percent = 100;
        bank_latency_min = 120;
        bank_latency_max = 250;
        bank_slow_percent = 0;
        max_outstanding = 100;
        pool_pages = 64;
        side_requests = 0;
      end
      "decerr": begin
        bursts_per_port = 250;
        decerr_percent = 25;
        id_count = 4;
      end
      "slverr": begin
        bursts_per_port = 250;
        poison_percent  = 15;
      end
      "xbar_hold": begin
        bursts_per_port = 250;
        hold_percent = 20;
      end
      "exclusive": begin
        bursts_per_port = 200;
        lock_percent = 100;
      end
      "backpressure": begin
        bursts_per_port = 200;
        ax_valid_percent = 40;
        w_valid_percent = 40;
        rready_percent = 25;
        bready_percent = 25;
        bank_ready_percent = 40;
        side_percent = 30;
      end
      "reset_midtraffic": begin
        bursts_per_port = 300;
        decerr_percent  = 5;
        side_requests   = 200;
      end
      "first_cycle": begin
        bursts_per_port  = 60;
        ax_valid_percent = 100;
      end
      "xbar_throughput": begin
        unlimited_bursts = 1;
        write_percent = 0;
        full_line_incr = 1;
        single_percent = 50;
        max_len = 7;
        long_percent = 0;
        id_count = 64;
        ax_valid_percent = 100;
        rready_percent = 100;
        bank_ready_percent = 100;
        bank_in_order = 1;
        bank_latency_min = 4;
        side_requests = 0;
        max_outstanding = 64;
        pool_pages = 64;
      end
      default: begin
        $fatal(1, "unknown test %s", name);
      end
    endcase
  endfunction

  function automatic void build_page_pool();
    page_pool.delete();
    page_pool.push_back('0);
    page_pool.push_back(AXI_ADDR_W'((longint'(1) << FLAT_ADDR_W) - 4096));
    while (page_pool.size() < pool_pages) begin
      page_pool.push_back({2'b00, 26'($urandom), 12'h000});
    end
  endfunction

  task automatic run_throughput();
    longint unsigned start_beats;
    longint unsigned end_beats;
    real lines_per_cycle;
    wait_cycles(THROUGHPUT_WARMUP);
    start_beats = r_beats[0] + r_beats[1] + r_beats[2] + r_beats[3];
    wait_cycles(THROUGHPUT_WINDOW);
    end_beats = r_beats[0] + r_beats[1] + r_beats[2] + r_beats[3];
    lines_per_cycle = real'(end_beats - start_beats) / real'(THROUGHPUT_WINDOW);
    $display("lines_per_cycle=%0.3f over %0d cycles", lines_per_cycle, THROUGHPUT_WINDOW);
    if (lines_per_cycle < THROUGHPUT_TARGET) begin
      fail($sformatf(
           "lines_per_cycle %0.3f below the target %0.1f", lines_per_cycle, THROUGHPUT_TARGET));
    end
    stimulus_on = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "smoke";
    end
    cycle_limit = 400000;
    configure(test_name);
    build_page_pool();
    rst_n = 1'b0;
    traffic_enable = 1'b0;
    first_cycle_taken = 0;
    stimulus_on = 1'b1;

    // Masters present addresses while the block is still closed
    reset_block(5, (test_name == "first_cycle") ? 50 : 10);
    clear_counts();

    if (test_name == "xbar_throughput") begin
      run_throughput();
    end else if (test_name == "reset_midtraffic") begin
      for (int round = 0; round < 3; round++) begin
        wait_cycles($urandom_range(1500, 300));
        reset_block($urandom_range(4, 1), $urandom_range(30, 0));
        clear_counts();
      end
    end
    drain();
    final_checks();
    $display("%0d addresses taken in first enabled cycles", first_cycle_taken);
    $display("write slots full in %0d port cycles, a reorder array full in %0d port cycles",
             write_slots_full_cycles, read_array_full_cycles);
    if (test_name == "slots_full" && (write_slots_full_cycles == 0 || read_array_full_cycles == 0))
    begin
      fail("the write slots or the reorder arrays never filled");
    end
    if (test_name == "first_cycle" && first_cycle_taken == 0) begin
      fail("no address was waiting when traffic was enabled");
    end
    if (test_name == "xbar_hold" && held_takes_checked < 1000) begin
      fail($sformatf("only %0d requests were taken with a hold up", held_takes_checked));
    end
    $display("%0d requests checked against a hold", held_takes_checked);

    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", error_count);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
