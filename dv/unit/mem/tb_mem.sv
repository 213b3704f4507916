// Testbench for the memory ports: seven random sources and six AXI memory models.
module tb_mem;
  import akm_pkg::*;
  import tb_mem_pkg::*;

  logic clk;
  logic rst_n;
  longint unsigned cycle_limit;
  string test_name;

  // Source interfaces, the block and the memory models
  akm_mem_if src_if[NUM_MEM_SOURCES] ();

  logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_awid;
  logic [NUM_HBM_PORTS-1:0][MEM_ADDR_W-1:0] hbm_axi_awaddr;
  logic [NUM_HBM_PORTS-1:0][AXI_LEN_W-1:0] hbm_axi_awlen;
  logic [NUM_HBM_PORTS-1:0][2:0] hbm_axi_awsize;
  logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_awburst;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_awvalid;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_awready;
  logic [NUM_HBM_PORTS-1:0][DATA_W-1:0] hbm_axi_wdata;
  logic [NUM_HBM_PORTS-1:0][STRB_W-1:0] hbm_axi_wstrb;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_wlast;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_wvalid;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_wready;
  logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_bid;
  logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_bresp;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_bvalid;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_bready;
  logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_arid;
  logic [NUM_HBM_PORTS-1:0][MEM_ADDR_W-1:0] hbm_axi_araddr;
  logic [NUM_HBM_PORTS-1:0][AXI_LEN_W-1:0] hbm_axi_arlen;
  logic [NUM_HBM_PORTS-1:0][2:0] hbm_axi_arsize;
  logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_arburst;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_arvalid;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_arready;
  logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_rid;
  logic [NUM_HBM_PORTS-1:0][DATA_W-1:0] hbm_axi_rdata;
  logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_rresp;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_rlast;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_rvalid;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_rready;

  logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_awid;
  logic [NUM_DDR_PORTS-1:0][MEM_ADDR_W-1:0] ddr_axi_awaddr;
  logic [NUM_DDR_PORTS-1:0][AXI_LEN_W-1:0] ddr_axi_awlen;
  logic [NUM_DDR_PORTS-1:0][2:0] ddr_axi_awsize;
  logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_awburst;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_awvalid;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_awready;
  logic [NUM_DDR_PORTS-1:0][DATA_W-1:0] ddr_axi_wdata;
  logic [NUM_DDR_PORTS-1:0][STRB_W-1:0] ddr_axi_wstrb;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_wlast;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_wvalid;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_wready;
  logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_bid;
  logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_bresp;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_bvalid;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_bready;
  logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_arid;
  logic [NUM_DDR_PORTS-1:0][MEM_ADDR_W-1:0] ddr_axi_araddr;
  logic [NUM_DDR_PORTS-1:0][AXI_LEN_W-1:0] ddr_axi_arlen;
  logic [NUM_DDR_PORTS-1:0][2:0] ddr_axi_arsize;
  logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_arburst;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_arvalid;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_arready;
  logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_rid;
  logic [NUM_DDR_PORTS-1:0][DATA_W-1:0] ddr_axi_rdata;
  logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_rresp;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_rlast;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_rvalid;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_rready;

  akm_mem_ports u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .src(src_if),
      .hbm_axi_awid(hbm_axi_awid),
      .hbm_axi_awaddr(hbm_axi_awaddr),
      .hbm_axi_awlen(hbm_axi_awlen),
      .hbm_axi_awsize(hbm_axi_awsize),
      .hbm_axi_awburst(hbm_axi_awburst),
      .hbm_axi_awvalid(hbm_axi_awvalid),
      .hbm_axi_awready(hbm_axi_awready),
      .hbm_axi_wdata(hbm_axi_wdata),
      .hbm_axi_wstrb(hbm_axi_wstrb),
      .hbm_axi_wlast(hbm_axi_wlast),
      .hbm_axi_wvalid(hbm_axi_wvalid),
      .hbm_axi_wready(hbm_axi_wready),
      .hbm_axi_bid(hbm_axi_bid),
      .hbm_axi_bresp(hbm_axi_bresp),
      .hbm_axi_bvalid(hbm_axi_bvalid),
      .hbm_axi_bready(hbm_axi_bready),
      .hbm_axi_arid(hbm_axi_arid),
      .hbm_axi_araddr(hbm_axi_araddr),
      .hbm_axi_arlen(hbm_axi_arlen),
      .hbm_axi_arsize(hbm_axi_arsize),
      .hbm_axi_arburst(hbm_axi_arburst),
      .hbm_axi_arvalid(hbm_axi_arvalid),
      .hbm_axi_arready(hbm_axi_arready),
      .hbm_axi_rid(hbm_axi_rid),
      .hbm_axi_rdata(hbm_axi_rdata),
      .hbm_axi_rresp(hbm_axi_rresp),
      .hbm_axi_rlast(hbm_axi_rlast),
      .hbm_axi_rvalid(hbm_axi_rvalid),
      .hbm_axi_rready(hbm_axi_rready),
      .ddr_axi_awid(ddr_axi_awid),
      .ddr_axi_awaddr(ddr_axi_awaddr),
      .ddr_axi_awlen(ddr_axi_awlen),
      .ddr_axi_awsize(ddr_axi_awsize),
      .ddr_axi_awburst(ddr_axi_awburst),
      .ddr_axi_awvalid(ddr_axi_awvalid),
      .ddr_axi_awready(ddr_axi_awready),
      .ddr_axi_wdata(ddr_axi_wdata),
      .ddr_axi_wstrb(ddr_axi_wstrb),
      .ddr_axi_wlast(ddr_axi_wlast),
      .ddr_axi_wvalid(ddr_axi_wvalid),
      .ddr_axi_wready(ddr_axi_wready),
      .ddr_axi_bid(ddr_axi_bid),
      .ddr_axi_bresp(ddr_axi_bresp),
      .ddr_axi_bvalid(ddr_axi_bvalid),
      .ddr_axi_bready(ddr_axi_bready),
      .ddr_axi_arid(ddr_axi_arid),
      .ddr_axi_araddr(ddr_axi_araddr),
      .ddr_axi_arlen(ddr_axi_arlen),
      .ddr_axi_arsize(ddr_axi_arsize),
      .ddr_axi_arburst(ddr_axi_arburst),
      .ddr_axi_arvalid(ddr_axi_arvalid),
      .ddr_axi_arready(ddr_axi_arready),
      .ddr_axi_rid(ddr_axi_rid),
      .ddr_axi_rdata(ddr_axi_rdata),
      .ddr_axi_rresp(ddr_axi_rresp),
      .ddr_axi_rlast(ddr_axi_rlast),
      .ddr_axi_rvalid(ddr_axi_rvalid),
      .ddr_axi_rready(ddr_axi_rready)
  );

  for (genvar s = 0; s < NUM_MEM_SOURCES; s++) begin : g_source
    tb_mem_source #(
        .SOURCE(s)
    ) u_source (
        .clk  (clk),
        .rst_n(rst_n),
        .mem  (src_if[s])
    );
  end

  for (genvar p = 0; p < NUM_HBM_PORTS; p++) begin : g_hbm
    tb_mem_axi_slave #(
        .PORT(p)
    ) u_slave (
        .clk(clk),
        .rst_n(rst_n),
        .awid(hbm_axi_awid[p]),
        .awaddr(hbm_axi_awaddr[p]),
        .awlen(hbm_axi_awlen[p]),
        .awsize(hbm_axi_awsize[p]),
        .awburst(hbm_axi_awburst[p]),
        .awvalid(hbm_axi_awvalid[p]),
        .awready(hbm_axi_awready[p]),
        .wdata(hbm_axi_wdata[p]),
        .wstrb(hbm_axi_wstrb[p]),
        .wlast(hbm_axi_wlast[p]),
        .wvalid(hbm_axi_wvalid[p]),
        .wready(hbm_axi_wready[p]),
        .bid(hbm_axi_bid[p]),
        .bresp(hbm_axi_bresp[p]),
        .bvalid(hbm_axi_bvalid[p]),
        .bready(hbm_axi_bready[p]),
        .arid(hbm_axi_arid[p]),
        .araddr(hbm_axi_araddr[p]),
        .arlen(hbm_axi_arlen[p]),
        .arsize(hbm_axi_arsize[p]),
        .arburst(hbm_axi_arburst[p]),
        .arvalid(hbm_axi_arvalid[p]),
        .arready(hbm_axi_arready[p]),
        .rid(hbm_axi_rid[p]),
        .rdata(hbm_axi_rdata[p]),
        .rresp(hbm_axi_rresp[p]),
        .rlast(hbm_axi_rlast[p]),
        .rvalid(hbm_axi_rvalid[p]),
        .rready(hbm_axi_rready[p])
    );
  end

  for (genvar p = 0; p < NUM_DDR_PORTS; p++) begin : g_ddr
    tb_mem_axi_slave #(
        .PORT(NUM_HBM_PORTS + p)
    ) u_slave (
        .clk(clk),
        .rst_n(rst_n),
        .awid(ddr_axi_awid[p]),
        .awaddr(ddr_axi_awaddr[p]),
        .awlen(ddr_axi_awlen[p]),
        .awsize(ddr_axi_awsize[p]),
        .awburst(ddr_axi_awburst[p]),
        .awvalid(ddr_axi_awvalid[p]),
        .awready(ddr_axi_awready[p]),
        .wdata(ddr_axi_wdata[p]),
        .wstrb(ddr_axi_wstrb[p]),
        .wlast(ddr_axi_wlast[p]),
        .wvalid(ddr_axi_wvalid[p]),
        .wready(ddr_axi_wready[p]),
        .bid(ddr_axi_bid[p]),
        .bresp(ddr_axi_bresp[p]),
        .bvalid(ddr_axi_bvalid[p]),
        .bready(ddr_axi_bready[p]),
        .arid(ddr_axi_arid[p]),
        .araddr(ddr_axi_araddr[p]),
        .arlen(ddr_axi_arlen[p]),
        .arsize(ddr_axi_arsize[p]),
        .arburst(ddr_axi_arburst[p]),
        .arvalid(ddr_axi_arvalid[p]),
        .arready(ddr_axi_arready[p]),
        .rid(ddr_axi_rid[p]),
        .rdata(ddr_axi_rdata[p]),
        .rresp(ddr_axi_rresp[p]),
        .rlast(ddr_axi_rlast[p]),
        .rvalid(ddr_axi_rvalid[p]),
        .rready(ddr_axi_rready[p])
    );
  end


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

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_traffic();
    end
  end

  task automatic apply_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic set_defaults();
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      source_rate[s] = 0;
      source_write_percent[s] = 50;
      source_ports[s] = '1;
      source_max_outstanding[s] = 64;
      source_valid_in_reset[s] = 1'b0;
    end
    for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
      slave_ar_ready[p] = 100;
      slave_aw_ready[p] = 100;
      slave_w_ready[p] = 100;
      slave_min_latency[p] = 1;
      slave_max_latency[p] = 1;
      slave_answer_percent[p] = 100;
      slave_error_percent[p] = 0;
      slave_w_after_aw[p] = 1'b0;
    end
  endtask

  task automatic randomize_memories(input int unsigned error_percent);
    for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
      slave_ar_ready[p] = $urandom_range(100, 30);
      slave_aw_ready[p] = $urandom_range(100, 30);
      slave_w_ready[p] = $urandom_range(100, 30);
      slave_min_latency[p] = $urandom_range(10, 1);
      slave_max_latency[p] = $urandom_range(160, 20);
      slave_answer_percent[p] = $urandom_range(100, 50);
      slave_error_percent[p] = error_percent;
      slave_w_after_aw[p] = (p % 2 == 1);
    end
  endtask

  task automatic randomize_sources(input int unsigned min_rate, input int unsigned max_rate);
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      source_rate[s] = $urandom_range(max_rate, min_rate);
      source_write_percent[s] = $urandom_range(70, 30);
      source_ports[s] = '1;
      source_max_outstanding[s] = 96;
    end
  endtask

  // Stop the sources and wait for every answer
  task automatic drain(input int unsigned limit);
    int unsigned waited = 0;
    quiet_all();
    run(4);
    while (total_outstanding() != 0 && waited < limit) begin
      run(1);
      waited++;
    end
    if (total_outstanding() != 0) begin
      fail($sformatf("%0d accesses still unanswered after %0d cycles", total_outstanding(), limit));
    end
    run(4);
  endtask

  task automatic require(input bit condition, input string message);
    if (!condition) begin
      fail(message);
    end
  endtask

  function automatic int unsigned total_ar(int unsigned port);
    int unsigned total = 0;
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      total += ar_count[port][s];
    end
    return total;
  endfunction

  function automatic int unsigned total_aw(int unsigned port);
    int unsigned total = 0;
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      total += aw_count[port][s];
    end
    return total;
  endfunction

  // Everything at once: all sources, all ports, backpressure, errors
  task automatic test_random();
    randomize_memories(10);
    randomize_sources(20, 90);
    run(20000);
    drain(5000);
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
        require(ar_count[p][s] > 0 && aw_count[p][s] > 0, $sformatf(
                "source %0d never read and wrote port %0d", s, p));
      end
    end
    require(error_answers > 0, "no error response was returned");
    require(answers == requests, "answers and requests differ");
  endtask

  // Seven backlogged sources share one port evenly, and a light source is
  // never held up by a heavy one
  task automatic test_fairness();
    int unsigned mean;
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      source_rate[s] = 100;
      source_write_percent[s] = 0;
      source_ports[s] = 6'b000001;
      source_max_outstanding[s] = 200;
    end
    slave_min_latency[0] = 30;
    slave_max_latency[0] = 30;
    run(500);
    clear_counts();
    run(7000);
    mean = total_ar(0) / NUM_MEM_SOURCES;
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      $display("fairness: source %0d issued %0d of %0d reads", s, ar_count[0][s], total_ar(0));
      require(ar_count[0][s] + 3 >= mean && ar_count[0][s] <= mean + 3, $sformatf(
              "source %0d got %0d reads, mean %0d", s, ar_count[0][s], mean));
    end
    require(total_ar(0) >= 6900, $sformatf("port 0 issued only %0d reads", total_ar(0)));
    drain(2000);

    // Heavy writer and light reader on one port with a slow AR and AW
    quiet_all();
    source_rate[0] = 100;
    source_write_percent[0] = 50;
    source_ports[0] = 6'b000001;
    source_max_outstanding[0] = 400;
    source_rate[1] = 5;
    source_write_percent[1] = 50;
    source_ports[1] = 6'b000001;
    slave_ar_ready[0] = 50;
    slave_aw_ready[0] = 50;
    slave_w_ready[0] = 50;
    clear_counts();
    run(6000);
    $display("fairness: light source waited at most %0d cycles, heavy source %0d",
             worst_issue_wait[1], worst_issue_wait[0]);
    require(ar_count[0][1] + aw_count[0][1] > 100, "light source hardly issued");
    require(worst_issue_wait[1] <= 24, $sformatf(
            "light source waited %0d cycles behind the heavy one", worst_issue_wait[1]));
    drain(4000);
  endtask

  // Many ports returning to one source take turns
  task automatic test_answer_fairness();
    int unsigned delivered[NUM_MEM_PORTS];
    int unsigned held[NUM_MEM_PORTS];
    int unsigned fewest;
    int unsigned spread;
    int unsigned worst_spread;
    source_rate[0] = 100;
    source_write_percent[0] = 0;
    source_max_outstanding[0] = 480;
    for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
      slave_answer_percent[p] = 0;
    end
    run(700);
    quiet_all();
    run(20);
    clear_counts();
    for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
      held[p] = 0;
    end
    foreach (pending[0][tag]) begin
      held[pending[0][tag].port]++;
    end
    fewest = held[0];
    for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
      $display("answer_fairness: port %0d holds %0d answers", p, held[p]);
      fewest = (held[p] < fewest) ? held[p] : fewest;
      slave_answer_percent[p] = 100;
    end
    require(fewest >= 40, "too few answers held back to test fairness");
    drain(4000);

    // While every port still has answers, no port falls more than two behind
    for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
      delivered[p] = 0;
    end
    worst_spread = 0;
    for (int i = 0; i < delivery_order.size() && i < int'((fewest - 8) * NUM_MEM_PORTS); i++) begin
      int unsigned most;
      int unsigned least;
      delivered[delivery_order[i]]++;
      most  = 0;
      least = delivered[0];
      for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
        most  = (delivered[p] > most) ? delivered[p] : most;
        least = (delivered[p] < least) ? delivered[p] : least;
      end
      spread = most - least;
      worst_spread = (spread > worst_spread) ? spread : worst_spread;
    end
    $display("answer_fairness: widest gap between ports %0d answers", worst_spread);
    require(worst_spread <= 2, $sformatf("ports drifted %0d answers apart", worst_spread));

    // Reads and writes waiting for one source take turns
    source_rate[0] = 100;
    source_write_percent[0] = 50;
    for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
      slave_answer_percent[p] = 0;
    end
    run(700);
    quiet_all();
    run(20);
    clear_counts();
    held[0] = 0;
    held[1] = 0;
    foreach (pending[0][tag]) begin
      held[pending[0][tag].write?1 : 0]++;
    end
    fewest = (held[0] < held[1]) ? held[0] : held[1];
    $display("answer_fairness: %0d reads and %0d writes held", held[0], held[1]);
    require(fewest >= 100, "too few reads or writes held back");
    for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
      slave_answer_percent[p] = 100;
    end
    drain(4000);
    delivered[0] = 0;
    delivered[1] = 0;
    worst_spread = 0;
    for (int i = 0; i < delivery_order.size() && i < int'((fewest - 20) * 2); i++) begin
      delivered[(delivery_order[i]>=8)?1 : 0]++;
      spread = (delivered[0] > delivered[1]) ? delivered[0] - delivered[1]
          : delivered[1] - delivered[0];
      worst_spread = (spread > worst_spread) ? spread : worst_spread;
    end
    $display("answer_fairness: widest gap between reads and writes %0d answers", worst_spread);
    require(worst_spread <= 4, $sformatf("reads and writes drifted %0d answers apart", worst_spread
            ));
  endtask

  // One AR, one AW and one W per cycle per port
  task automatic test_saturate();
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      source_rate[s] = 100;
      source_write_percent[s] = 0;
      source_ports[s] = 6'b000001;
      source_max_outstanding[s] = 200;
    end
    for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
      slave_min_latency[p] = 60;
      slave_max_latency[p] = 60;
    end
    run(500);
    clear_counts();
    run(4000);
    $display("saturate: port 0 took %0d reads in 4000 cycles", total_ar(0));
    require(total_ar(0) >= 3800, "read rate below 0.95 per cycle");
    drain(2000);

    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      source_rate[s] = 100;
      source_write_percent[s] = 100;
      source_ports[s] = 6'b100000;
    end
    run(500);
    clear_counts();
    run(4000);
    $display("saturate: port 5 took %0d writes in 4000 cycles", total_aw(5));
    require(total_aw(5) >= 3800, "write rate below 0.95 per cycle");
    drain(2000);

    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      source_rate[s] = 100;
      source_write_percent[s] = (s < 4) ? 0 : 100;
      source_ports[s] = 6'b000100;
    end
    run(500);
    clear_counts();
    run(4000);
    $display("saturate: port 2 took %0d reads and %0d writes in 4000 cycles", total_ar(2),
             total_aw(2));
    require(total_ar(2) >= 3600 && total_aw(2) >= 3600, "mixed rate below 0.9 per cycle");
    drain(2000);
  endtask

  // Long latency uses up every ID of a channel
  task automatic test_id_exhaust();
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      source_rate[s] = 100;
      source_write_percent[s] = 0;
      source_ports[s] = 6'b001000;
      source_max_outstanding[s] = 200;
    end
    for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
      slave_min_latency[p] = 300;
      slave_max_latency[p] = 400;
      slave_ar_ready[p] = 80;
      slave_aw_ready[p] = 80;
      slave_w_ready[p] = 80;
    end
    run(3000);
    drain(2000);
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      source_rate[s] = 100;
      source_write_percent[s] = 100;
      source_ports[s] = 6'b010000;
    end
    run(3000);
    drain(2000);
    $display("id_exhaust: most reads outstanding %0d on port 3, writes %0d on port 4",
             g_hbm[3].u_slave.most_reads_out, g_ddr[0].u_slave.most_writes_out);
    require(g_hbm[3].u_slave.most_reads_out == 128, "port 3 never had 128 reads outstanding");
    require(g_ddr[0].u_slave.most_writes_out == 128, "port 4 never had 128 writes outstanding");
  endtask

  // Writes accepted by the block whose beat has not reached memory yet, per
  // port, and the most seen since the last clear
  bit watch_write_backlog = 1'b0;
  int unsigned most_write_backlog[NUM_MEM_PORTS];

  always @(posedge clk) begin
    if (watch_write_backlog && rst_n) begin
      int unsigned backlog[NUM_MEM_PORTS];
      for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
        backlog[p] = 0;
      end
      for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
        foreach (pending[s][tag]) begin
          if (pending[s][tag].write && !pending[s][tag].at_memory) begin
            backlog[pending[s][tag].port]++;
          end
        end
      end
      for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
        if (backlog[p] > most_write_backlog[p]) begin
          most_write_backlog[p] = backlog[p];
        end
      end
    end
  end

  // Every source writes to every port while W is held back, so the write
  // queues, the W order and the write data RAM of each port stay full. The
  // scoreboard checks every beat at the memory against the data its source
  // sent, and reads in the second half return what the memory holds.
  task automatic test_write_fill();
    for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
      slave_ar_ready[p] = 100;
      slave_aw_ready[p] = $urandom_range(100, 40);
      slave_w_ready[p] = $urandom_range(8, 4);
      slave_min_latency[p] = 20;
      slave_max_latency[p] = 160;
      slave_answer_percent[p] = 100;
      slave_w_after_aw[p] = (p % 2 == 1);
      most_write_backlog[p] = 0;
    end
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      source_rate[s] = 100;
      source_write_percent[s] = 100;
      source_ports[s] = '1;
      source_max_outstanding[s] = 200;
    end
    // The peak backlog of a port depends on how the random traffic falls, so
    // after 6,000 cycles we go on until every port has held 12 writes, up to
    // 30,000 cycles in all
    watch_write_backlog = 1'b1;
    run(6000);
    for (int chunk = 0; chunk < 24; chunk++) begin
      bit all_full;
      all_full = 1'b1;
      for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
        all_full &= (most_write_backlog[p] >= 12);
      end
      if (all_full) break;
      run(1000);
    end
    for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
      $display("write_fill: port %0d held up to %0d writes short of memory", p,
               most_write_backlog[p]);
      require(most_write_backlog[p] >= 12, $sformatf(
              "port %0d never held 12 writes short of memory", p));
    end

    for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
      slave_w_ready[p] = $urandom_range(20, 5);
    end
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      source_write_percent[s] = 60;
    end
    run(6000);
    drain(8000);
    watch_write_backlog = 1'b0;
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
        require(aw_count[p][s] > 0, $sformatf("source %0d never wrote port %0d", s, p));
      end
    end
    $display("write_fill: %0d writes requested, %0d checked at memory", writes_requested,
             writes_checked);
    require(writes_requested > 2000, "too few writes");
    require(writes_checked == writes_requested, "not every write was checked at memory");
    require(answers == requests, "answers and requests differ");
  endtask

  // Resets in mid-traffic, with requests waiting in the first cycle after each
  task automatic test_reset();
    randomize_memories(5);
    randomize_sources(30, 90);
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      source_valid_in_reset[s] = 1'b1;
    end
    for (int round = 0; round < 6; round++) begin
      run($urandom_range(1500, 200));
      require(total_outstanding() > 0, "no traffic in flight at the reset");
      apply_reset($urandom_range(5, 1));
    end
    run(2000);
    drain(5000);
    require(answers > 1000, "too little traffic after the resets");
  endtask

  initial begin
    rst_n = 1'b0;
    cycle_limit = 400000;
    set_defaults();
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    apply_reset(4);

    case (test_name)
      "random": test_random();
      "fairness": test_fairness();
      "answer_fairness": test_answer_fairness();
      "saturate": test_saturate();
      "id_exhaust": test_id_exhaust();
      "reset": test_reset();
      "write_fill": test_write_fill();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%s: %0d requests, %0d answers (%0d with an error response)", test_name, requests,
             answers, error_answers);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
