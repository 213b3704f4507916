// Write stream with slow bank acknowledgements under the token buckets
module tb_wstream;
  import akm_pkg::*;
  import tb_ingress_pkg::*;

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned STALL_LIMIT = 5000;
  localparam int unsigned RUN_CYCLES = 40000;
  localparam logic [TENANT_W-1:0] HEAVY_TENANT = TENANT_W'(9);
  localparam logic [TOKEN_W-1:0] RATE = TOKEN_W'(256);
  localparam logic [TOKEN_W-1:0] DEPTH = TOKEN_W'(64);
  localparam int unsigned HEAVY_PERCENT = 75;

  typedef struct {
    int unsigned beats;
    int unsigned requests;
    int unsigned acks;
  } burst_record_t;

  logic clk;
  logic rst_n;
  logic traffic_enable;
  string test_name;
  longint unsigned cycle_limit;
  int unsigned stalled_cycles;
  int unsigned slow_percent;
  int unsigned slow_min;
  int unsigned slow_max;
  longint unsigned span_target;
  bit expect_slots_full;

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
  akm_dev_rsp_if port_rsp[NUM_BANKS] ();
  akm_fault_if fault_if[NUM_DEV_PORTS] ();

  // One line per cycle for the heavy tenant, the others unregulated
  always_comb begin
    cfg_if.cfg = '0;
    cfg_if.cfg.traffic_enable = traffic_enable;
    cfg_if.cfg.ingress_rate[HEAVY_TENANT] = RATE;
    cfg_if.cfg.ingress_depth[HEAVY_TENANT] = DEPTH;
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
        .rsp(port_rsp),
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

    always @(posedge clk) begin
      if (rst_n && fault_if[p].valid) begin
        fail($sformatf("port %0d: fault raised with no decode error sent", p));
      end
    end
  end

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

    tb_wstream_delay #(
        .BANK(b)
    ) u_delay (
        .clk(clk),
        .rst_n(rst_n),
        .slow_percent(slow_percent),
        .slow_min(slow_min),
        .slow_max(slow_max),
        .bank_side(bank_rsp[b]),
        .port_side(port_rsp[b])
    );

    tb_ingress_side #(
        .BANK(b)
    ) u_side (
        .clk  (clk),
        .rst_n(rst_n),
        .host (host_req[b]),
        .probe(probe_req[b])
    );
  end

  // B after the last line, from the port pins and the bank returns alone
  longint unsigned longest_span;
  longint unsigned held_cycles;
  longint unsigned write_bursts;
  longint unsigned slots_full_cycles;

  for (genvar p = 0; p < NUM_DEV_PORTS; p++) begin : g_monitor
    burst_record_t records[longint unsigned];
    longint unsigned open_by_id[NUM_IDS][$];
    longint unsigned slot_owner[WR_SLOTS];
    longint unsigned next_serial;
    longint unsigned request_serial;
    logic [NUM_BANKS-1:0] ack_valid;
    logic [NUM_BANKS-1:0][WR_SLOT_W-1:0] ack_slot;

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_ack
      assign ack_valid[b] = port_rsp[b].wr_valid[p];
      assign ack_slot[b]  = port_rsp[b].wr[p].tag[WR_SLOT_W-1:0];
    end

    always @(posedge clk) begin
      longint unsigned serial;
      if (!rst_n) begin
        records.delete();
        foreach (open_by_id[i]) begin
          open_by_id[i].delete();
        end
        next_serial = 0;
        request_serial = 0;
      end else begin
        if (port_req[p].valid && !regulated_req[p].valid) begin
          held_cycles++;
        end
        if (!g_port[p].u_ingress.wslot_free_any) begin
          slots_full_cycles++;
        end

        // Address in
        if (awvalid[p] && awready[p]) begin
          records[next_serial] = '{beats: int'(awlen[p]) + 1, requests: 0, acks: 0};
          open_by_id[awid[p]].push_back(next_serial);
          next_serial++;
          write_bursts++;
        end

        // Line requests leave in W order
        if (port_req[p].valid && port_req[p].ready && port_req[p].req.op == OP_DEV_WR) begin
          if (records.exists(
                  request_serial
              ) && records[request_serial].requests == records[request_serial].beats) begin
            request_serial++;
          end
          if (!records.exists(request_serial)) begin
            fail($sformatf("port %0d: write request with no burst open", p));
          end else begin
            records[request_serial].requests++;
            slot_owner[port_req[p].req.tag[WR_SLOT_W-1:0]] = request_serial;
          end
        end

        // Bank acknowledgements
        for (int b = 0; b < int'(NUM_BANKS); b++) begin
          if (ack_valid[b]) begin
            serial = slot_owner[ack_slot[b]];
            if (!records.exists(serial) || records[serial].acks >= records[serial].requests) begin
              fail($sformatf("port %0d: bank %0d acknowledged a write never sent", p, b));
            end else begin
              records[serial].acks++;
            end
          end
        end

        // Write responses
        if (bvalid[p] && bready[p]) begin
          if (open_by_id[bid[p]].size() == 0) begin
            fail($sformatf("port %0d: B for ID %0d with no write open", p, bid[p]));
          end else begin
            serial = open_by_id[bid[p]].pop_front();
            if (records[serial].acks != records[serial].beats) begin
              fail($sformatf(
                   "port %0d: B for ID %0d after %0d of %0d line acknowledgements",
                   p,
                   bid[p],
                   records[serial].acks,
                   records[serial].beats
                   ));
            end
            if (next_serial - serial - 1 > longest_span) begin
              longest_span = next_serial - serial - 1;
            end
          end
        end
      end
    end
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

  function automatic bit all_idle();
    for (int i = 0; i < int'(NUM_DEV_PORTS); i++) begin
      if (!master_idle[i] || !side_idle[i] || !bank_idle[i]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic longint unsigned slow_acks();
    return g_bank[0].u_delay.slow_acks + g_bank[1].u_delay.slow_acks
        + g_bank[2].u_delay.slow_acks + g_bank[3].u_delay.slow_acks;
  endfunction

  // Test setup
  function automatic void configure(string name);
    unlimited_bursts = 1;
    write_percent = 85;
    fixed_percent = 0;
    wrap_percent = 0;
    full_line_incr = 1;
    single_percent = 100;
    max_len = 0;
    long_percent = 0;
    ax_valid_percent = 100;
    w_valid_percent = 100;
    rready_percent = 100;
    bready_percent = 90;
    bank_ready_percent = 100;
    bank_latency_min = 2;
    bank_latency_max = 24;
    bank_slow_percent = 0;
    side_requests = 0;
    max_outstanding = 96;
    pool_pages = 64;
    slow_percent = 2;
    slow_min = 800;
    slow_max = 1600;
    case (name)
      // Some burst must outlive the 256 later bursts of its port that an
      // 8-bit burst number can tell apart
      "write_stream": begin
        id_count = 64;
        span_target = 300;
        expect_slots_full = 0;
      end
      // A slow burst holds its ID, so its followers soon take every slot
      "write_stream_few_ids": begin
        id_count = 8;
        slow_percent = 1;
        span_target = 0;
        expect_slots_full = 1;
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
  endfunction

  // Most pages belong to the heavy tenant, so its bucket runs dry
  function automatic void build_page_pool();
    axi_addr_t page;
    page_pool.delete();
    while (page_pool.size() < pool_pages) begin
      page = {2'b00, 26'($urandom), 12'h000};
      if ($urandom_range(99) < HEAVY_PERCENT) begin
        page[15:12] = HEAVY_TENANT ^ page[19:16];
      end
      page_pool.push_back(page);
    end
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "write_stream";
    end
    cycle_limit = longint'(RUN_CYCLES) + 20000;
    configure(test_name);
    build_page_pool();
    stimulus_on = 1'b1;
    rst_n = 1'b0;
    traffic_enable = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    traffic_enable <= 1'b1;

    repeat (RUN_CYCLES) @(posedge clk);
    stimulus_on = 1'b0;
    while (!all_idle()) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    $display("%0d write bursts, %0d slow acknowledgements, %0d request cycles held by the buckets",
             write_bursts, slow_acks(), held_cycles);
    $display("longest burst life: %0d later write bursts on its port", longest_span);
    $display("write slots full in %0d port cycles", slots_full_cycles);
    if (longest_span < span_target) begin
      fail($sformatf("no burst stayed open across %0d later bursts", span_target));
    end
    if (expect_slots_full && slots_full_cycles == 0) begin
      fail("the write slots never filled");
    end
    if (held_cycles == 0) begin
      fail("the token buckets never held a request");
    end
    if (slow_acks() == 0) begin
      fail("no bank acknowledgement was held back");
    end

    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", error_count);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
