// Testbench of the ingress token buckets
module tb_regulator;
  import akm_pkg::*;

  localparam longint RATE_PERIOD = 256;
  localparam longint MIN_DEPTH = 64;
  localparam int unsigned STALL_LIMIT = 5000;

  logic clk;
  logic rst_n;
  string test_name;
  longint unsigned cycle_now;
  longint unsigned cycle_limit;
  int unsigned error_count;

  akm_cfg_if cfg_if ();
  akm_line_req_if port_in[NUM_DEV_PORTS] ();
  akm_line_req_if port_out[NUM_DEV_PORTS] ();

  // Knobs, applied at the next clock edge as a register write would be
  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] rate;
  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] depth;
  logic [NUM_TENANTS-1:0] refill;
  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] next_rate;
  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] next_depth;
  logic [NUM_TENANTS-1:0] next_refill;
  int unsigned demand_percent[NUM_DEV_PORTS];
  int unsigned ready_percent;
  logic [TENANT_W-1:0] port_tenant[NUM_DEV_PORTS];
  bit random_tenants;
  bit stimulus_on;
  bit present_at_release;

  // Observed traffic
  longint unsigned admitted_port[NUM_DEV_PORTS];
  longint unsigned admitted_tenant[NUM_TENANTS];
  longint unsigned sent_port[NUM_DEV_PORTS];
  longint unsigned made_port[NUM_DEV_PORTS];
  logic [NUM_DEV_PORTS-1:0] out_pending;

  // Flat copies of the channels for the loops below
  logic [NUM_DEV_PORTS-1:0] in_valid;
  logic [NUM_DEV_PORTS-1:0] out_valid;
  logic [NUM_DEV_PORTS-1:0] out_ready;
  logic [NUM_DEV_PORTS-1:0][TENANT_W-1:0] out_tenant;
  logic [NUM_DEV_PORTS-1:0] first_cycle;
  int unsigned first_cycle_admitted;
  int unsigned stalled_cycles;

  // Reference buckets, in 1/256 tokens, with the configuration they follow
  longint model_level[NUM_TENANTS];
  longint model_rate[NUM_TENANTS];
  longint model_limit[NUM_TENANTS];
  int unsigned refills_seen[NUM_TENANTS];

  always_comb begin
    cfg_if.cfg = '0;
    cfg_if.cfg.traffic_enable = 1'b1;
    for (int t = 0; t < int'(NUM_TENANTS); t++) begin
      cfg_if.cfg.ingress_rate[t].rate = rate[t];
      cfg_if.cfg.ingress_rate[t].refill = refill[t];
    end
    cfg_if.cfg.ingress_depth = depth;
  end

  // Every write raises the tenant's refill strobe for one cycle, whether or
  // not it changes a value
  always @(posedge clk) begin
    rate <= next_rate;
    depth <= next_depth;
    refill <= next_refill;
    next_refill = '0;
  end

  akm_ingress_regulator u_regulator (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_if),
      .port_in(port_in),
      .port_out(port_out)
  );

  function automatic void fail(string message);
    $display("ERROR: [cycle %0d] %s", cycle_now, message);
    error_count++;
    if (error_count >= 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic longint depth_of(logic [TOKEN_W-1:0] value);
    return (longint'(value) < MIN_DEPTH) ? MIN_DEPTH : longint'(value);
  endfunction

  // Request sources, which hold a request until it is taken as the ingress
  // request register does, and the crossbar stand-in
  for (genvar p = 0; p < NUM_DEV_PORTS; p++) begin : g_port
    int unsigned sequence_number;

    assign in_valid[p]   = port_in[p].valid;
    assign out_valid[p]  = port_out[p].valid;
    assign out_ready[p]  = port_out[p].ready;
    assign out_tenant[p] = port_out[p].req.tenant;
    assign made_port[p]  = longint'(sequence_number);

    function automatic akm_line_req_t next_request();
      akm_line_req_t item;
      item = '0;
      item.op = ($urandom_range(1) == 0) ? OP_DEV_RD : OP_DEV_WR;
      item.src = SRC_W'(p);
      item.line = {LINE_ADDR_W'($urandom)} ^ LINE_ADDR_W'(sequence_number);
      item.tenant = random_tenants ? TENANT_W'($urandom_range(NUM_TENANTS - 1)) : port_tenant[p];
      item.tag = REQ_TAG_W'(sequence_number);
      if (item.op == OP_DEV_WR) begin
        item.be   = {$urandom, $urandom};
        item.data = {16{$urandom}};
      end
      return item;
    endfunction

    always @(posedge clk) begin
      if (!rst_n) begin
        port_in[p].valid <= present_at_release;
        if (present_at_release) begin
          port_in[p].req <= next_request();
          sequence_number++;
        end
        port_out[p].ready <= 1'b0;
      end else begin
        if (!port_in[p].valid || port_in[p].ready) begin
          if (stimulus_on && $urandom_range(99) < demand_percent[p]) begin
            port_in[p].valid <= 1'b1;
            port_in[p].req   <= next_request();
            sequence_number++;
          end else begin
            port_in[p].valid <= 1'b0;
          end
        end
        port_out[p].ready <= ($urandom_range(99) < ready_percent);
      end
    end

    // The regulator only passes requests through, and the first cycle a
    // request shows valid toward the crossbar is the cycle it took its token
    always @(posedge clk) begin
      if (!rst_n) begin
        out_pending[p] <= 1'b0;
        first_cycle[p] <= 1'b1;
      end else begin
        first_cycle[p] <= 1'b0;
        if (port_out[p].valid && !port_in[p].valid) begin
          fail($sformatf("port %0d: valid toward the crossbar with no request", p));
        end
        if (port_out[p].valid && port_out[p].req != port_in[p].req) begin
          fail($sformatf("port %0d: request changed on its way through", p));
        end
        if (port_in[p].ready != (port_out[p].valid && port_out[p].ready)) begin
          fail($sformatf(
               "port %0d: ready %0d toward the port, valid %0d ready %0d at the crossbar",
               p,
               port_in[p].ready,
               port_out[p].valid,
               port_out[p].ready
               ));
        end
        if (out_pending[p] && !port_out[p].valid) begin
          fail($sformatf("port %0d: a granted request was withdrawn", p));
        end
        if (port_out[p].valid && port_out[p].ready) begin
          sent_port[p]++;
        end
        out_pending[p] <= port_out[p].valid && !port_out[p].ready;
      end
    end
  end

  // Admissions against the reference buckets. A tenant's bucket gains RATE
  // 256ths of a token every cycle up to its depth, and a request may take its
  // token only from a bucket holding a whole one. The cycle that shows a
  // write's refill strobe still follows the old values, and the lines of a
  // regulated tenant admitted in it are taken from the refilled bucket.
  always @(posedge clk) begin
    cycle_now++;
    if (cycle_now > cycle_limit) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle_now);
      $fatal(1, "watchdog");
    end

    if (!rst_n) begin
      for (int t = 0; t < int'(NUM_TENANTS); t++) begin
        model_rate[t]  = longint'(rate[t]);
        model_limit[t] = depth_of(depth[t]);
        model_level[t] = model_limit[t] * RATE_PERIOD;
      end
      stalled_cycles = 0;
    end else begin
      int admitted[NUM_TENANTS];
      bit moved;
      admitted = '{default: 0};
      moved = 1'b0;
      for (int p = 0; p < int'(NUM_DEV_PORTS); p++) begin
        logic [TENANT_W-1:0] tenant;
        tenant = out_tenant[p];
        if (out_valid[p] && !out_pending[p]) begin
          admitted[tenant]++;
          admitted_port[p]++;
          admitted_tenant[tenant]++;
          if (first_cycle[p]) begin
            first_cycle_admitted++;
          end
        end
        if (first_cycle[p] && in_valid[p] && !out_valid[p]
            && (model_rate[tenant] == 0 || model_level[tenant] >= longint'(NUM_DEV_PORTS) * RATE_PERIOD))
        begin
          fail($sformatf(
               "port %0d: tenant %0d not admitted in the first cycle after reset", p, tenant));
        end
        if (in_valid[p] && model_rate[tenant] == 0 && !out_valid[p]) begin
          fail($sformatf("port %0d: unregulated tenant %0d waited", p, tenant));
        end
        moved = moved || (out_valid[p] && out_ready[p]) || !in_valid[p];
      end

      for (int t = 0; t < int'(NUM_TENANTS); t++) begin
        bit was_regulated;
        was_regulated = (model_rate[t] != 0);
        if (was_regulated) begin
          if (longint'(admitted[t]) * RATE_PERIOD > model_level[t]) begin
            fail($sformatf(
                 "tenant %0d: %0d lines admitted with %0.2f tokens in the bucket",
                 t,
                 admitted[t],
                 real'(model_level[t]) / real'(RATE_PERIOD)
                 ));
          end
          model_level[t] -= longint'(admitted[t]) * RATE_PERIOD;
        end
        if (refill[t]) begin
          model_rate[t]  = longint'(rate[t]);
          model_limit[t] = depth_of(depth[t]);
          model_level[t] = model_limit[t] * RATE_PERIOD;
          if (was_regulated) begin
            model_level[t] -= longint'(admitted[t]) * RATE_PERIOD;
          end
          refills_seen[t]++;
        end else if (model_rate[t] != 0) begin
          model_level[t] += model_rate[t];
          if (model_level[t] > model_limit[t] * RATE_PERIOD) begin
            model_level[t] = model_limit[t] * RATE_PERIOD;
          end
        end
      end

      stalled_cycles = moved ? 0 : stalled_cycles + 1;
      if (stalled_cycles > STALL_LIMIT) begin
        $display("ERROR: no request moved for %0d cycles", stalled_cycles);
        $fatal(1, "watchdog");
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_block(int unsigned cycles);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
    @(posedge clk);
    present_at_release <= 1'b0;
  endtask

  function automatic void set_bucket(int tenant, int unsigned new_rate, int unsigned new_depth);
    next_rate[tenant] = TOKEN_W'(new_rate);
    next_depth[tenant] = TOKEN_W'(new_depth);
    next_refill[tenant] = 1'b1;
  endfunction

  function automatic void set_ports(int t0, int t1, int t2, int t3);
    port_tenant[0] = TENANT_W'(t0);
    port_tenant[1] = TENANT_W'(t1);
    port_tenant[2] = TENANT_W'(t2);
    port_tenant[3] = TENANT_W'(t3);
  endfunction

  // Lines admitted for one tenant over a window must stay inside the bucket
  // formula, and a tenant that always asks must get at least 99% of its rate
  task automatic check_rate(int tenant, longint unsigned start_count, longint unsigned window);
    longint unsigned count;
    real expected;
    real bound;
    count = admitted_tenant[tenant] - start_count;
    expected = real'(rate[tenant]) * real'(window) / real'(RATE_PERIOD);
    bound = real'(depth_of(depth[tenant])) + expected;
    $display("tenant %0d: %0d lines in %0d cycles, rate %0d gives %0.1f, bound %0.1f", tenant,
             count, window, rate[tenant], expected, bound);
    if (real'(count) > bound) begin
      fail($sformatf("tenant %0d: %0d lines over the bound %0.1f", tenant, count, bound));
    end
    if (real'(count) < 0.99 * expected) begin
      fail($sformatf("tenant %0d: %0d lines, below 99%% of %0.1f", tenant, count, expected));
    end
  endtask

  task automatic run_rate();
    longint unsigned start  [NUM_TENANTS];
    longint unsigned window;
    window = 100 * RATE_PERIOD;
    wait_cycles(3000);
    foreach (start[t]) start[t] = admitted_tenant[t];
    wait_cycles(int'(window));
    check_rate(3, start[3], window);
    check_rate(7, start[7], window);
    check_rate(9, start[9], window);
  endtask

  task automatic run_depth();
    longint unsigned start4;
    longint unsigned start6;
    longint unsigned count4;
    longint unsigned count6;
    int unsigned burst;
    burst = 150;

    // Buckets are full after reset and idle time; then every port asks
    stimulus_on = 1'b0;
    wait_cycles(400);
    start4 = admitted_tenant[4];
    start6 = admitted_tenant[6];
    stimulus_on = 1'b1;
    wait_cycles(burst);
    count4 = admitted_tenant[4] - start4;
    count6 = admitted_tenant[6] - start6;
    $display("burst of %0d cycles: tenant 4 took %0d lines, tenant 6 took %0d lines", burst,
             count4, count6);
    // Tenant 4 asks on three ports, so its 300 tokens go in 100 cycles
    if (count4 < 300 || real'(count4) > 300.0 + 16.0 * real'(burst) / 256.0) begin
      fail($sformatf(
           "tenant 4: %0d lines in the burst, expected 300 to %0.1f",
           count4,
           300.0 + 16.0 * real'(burst) / 256.0
           ));
    end
    // A depth below 64 acts as 64
    if (count6 < 64 || real'(count6) > 64.0 + 8.0 * real'(burst) / 256.0) begin
      fail($sformatf(
           "tenant 6: %0d lines in the burst, expected 64 to %0.1f",
           count6,
           64.0 + 8.0 * real'(burst) / 256.0
           ));
    end
    wait_cycles(2000);
  endtask

  task automatic run_unregulated();
    wait_cycles(20000);
    // The request made at the last edge shows at the crossbar only now
    for (int p = 0; p < 3; p++) begin
      longint unsigned made;
      made = made_port[p];
      $display("port %0d: %0d requests made, %0d admitted", p, made, admitted_port[p]);
      if (admitted_port[p] + 1 < made || admitted_port[p] > made) begin
        fail($sformatf("port %0d: %0d requests made, %0d admitted", p, made, admitted_port[p]));
      end
    end
  endtask

  // A throttled tenant on port 0 must not slow the tenants of ports 1 to 3
  task automatic run_isolation();
    longint unsigned start[NUM_DEV_PORTS];
    longint unsigned solo[NUM_DEV_PORTS];
    longint unsigned window;
    window = 20000;
    wait_cycles(500);
    foreach (start[p]) start[p] = sent_port[p];
    wait_cycles(int'(window));
    foreach (solo[p]) solo[p] = sent_port[p] - start[p];

    set_bucket(5, 8, 64);
    wait_cycles(500);
    foreach (start[p]) start[p] = sent_port[p];
    wait_cycles(int'(window));
    for (int p = 0; p < int'(NUM_DEV_PORTS); p++) begin
      longint unsigned shared;
      shared = sent_port[p] - start[p];
      $display("port %0d: %0d lines with tenant 5 free, %0d with tenant 5 throttled", p, solo[p],
               shared);
      if (p > 0 && real'(shared) < 0.97 * real'(solo[p])) begin
        fail($sformatf("port %0d slowed from %0d to %0d lines", p, solo[p], shared));
      end
    end
    if (real'(sent_port[0] - start[0]) > 64.0 + 8.0 * real'(window) / 256.0 + 1.0) begin
      fail("port 0 was not throttled");
    end
  endtask

  // One tenant on four ports shares one budget, split fairly
  task automatic run_shared();
    longint unsigned start[NUM_DEV_PORTS];
    longint unsigned start_tenant;
    longint unsigned window;
    longint unsigned total;
    window = 100 * RATE_PERIOD;
    wait_cycles(1000);
    foreach (start[p]) start[p] = admitted_port[p];
    start_tenant = admitted_tenant[2];
    wait_cycles(int'(window));
    check_rate(2, start_tenant, window);
    total = admitted_tenant[2] - start_tenant;
    for (int p = 0; p < int'(NUM_DEV_PORTS); p++) begin
      longint unsigned count;
      count = admitted_port[p] - start[p];
      $display("port %0d: %0d of %0d lines", p, count, total);
      if (real'(count) < 0.22 * real'(total) || real'(count) > 0.28 * real'(total)) begin
        fail($sformatf("port %0d took %0d of %0d lines of one tenant", p, count, total));
      end
    end
  endtask

  // A write of the values a bucket already has refills it. Tenant 11 drains
  // its bucket of 200 on three ports, then a write of tenant 12's unchanged
  // values must leave it empty and a write of its own unchanged values must
  // give it 200 lines at once.
  task automatic run_refill_same();
    longint unsigned start;
    longint unsigned count;
    longint unsigned window;
    real bound;
    window = 150;
    bound = 1.0 + 4.0 * real'(window) / real'(RATE_PERIOD);

    wait_cycles(400);
    start = admitted_tenant[11];
    set_bucket(12, 0, 100);
    wait_cycles(int'(window));
    count = admitted_tenant[11] - start;
    $display("tenant 11: %0d lines after a write of tenant 12", count);
    if (real'(count) > bound) begin
      fail($sformatf("tenant 11: %0d lines after another tenant's write, at most %0.1f", count,
                     bound));
    end

    start = admitted_tenant[11];
    set_bucket(11, 4, 200);
    wait_cycles(int'(window));
    count = admitted_tenant[11] - start;
    $display("tenant 11: %0d lines after a write of its own unchanged values", count);
    if (count < 200 || real'(count) > 200.0 + bound) begin
      fail($sformatf("tenant 11: %0d lines after its refill, expected 200 to %0.1f", count,
                     200.0 + bound));
    end
    if (refills_seen[11] != 1 || refills_seen[12] != 1) begin
      fail($sformatf("refill strobes seen: %0d for tenant 11 and %0d for tenant 12, expected 1",
                     refills_seen[11], refills_seen[12]));
    end
  endtask

  function automatic void random_buckets();
    for (int t = 0; t < int'(NUM_TENANTS); t++) begin
      case ($urandom_range(
          4
      ))
        0: set_bucket(t, 0, $urandom_range(200));
        1: set_bucket(t, $urandom_range(8, 1), $urandom_range(100));
        2: set_bucket(t, $urandom_range(256, 16), $urandom_range(400, 50));
        3: set_bucket(t, $urandom_range(1200, 256), $urandom_range(2000));
        default: set_bucket(t, $urandom_range(65535, 1), $urandom_range(65535));
      endcase
    end
  endfunction

  task automatic run_random();
    for (int round = 0; round < 10; round++) begin
      ready_percent = $urandom_range(100, 40);
      foreach (demand_percent[p]) demand_percent[p] = $urandom_range(100, 20);
      wait_cycles($urandom_range(3000, 500));
      random_buckets();
    end
  endtask

  task automatic run_reset_midtraffic();
    for (int round = 0; round < 5; round++) begin
      wait_cycles($urandom_range(2500, 200));
      if ($urandom_range(1) == 0) begin
        random_buckets();
      end
      present_at_release <= 1'b1;
      reset_block($urandom_range(4, 1));
    end
    wait_cycles(1000);
    if (first_cycle_admitted == 0) begin
      fail("no request was admitted in a first cycle after reset");
    end
  endtask

  function automatic void configure(string name);
    next_rate = '0;
    next_depth = '0;
    next_refill = '0;
    ready_percent = 100;
    random_tenants = 1'b0;
    foreach (demand_percent[p]) demand_percent[p] = 100;
    case (name)
      "rate", "rate_backpressure": begin
        set_ports(3, 3, 7, 9);
        set_bucket(3, 64, 100);
        set_bucket(7, 200, 64);
        set_bucket(9, 5, 0);
        // With a 60% ready a port sends at most 0.6 lines per cycle, so
        // tenant 7 gets a rate it can still use up
        if (name == "rate_backpressure") begin
          ready_percent = 60;
          set_bucket(7, 100, 64);
        end
      end
      "depth": begin
        set_ports(4, 4, 4, 6);
        set_bucket(4, 16, 300);
        set_bucket(6, 8, 10);
      end
      "unregulated": begin
        set_ports(1, 2, 3, 4);
        set_bucket(4, 2, 64);
        foreach (demand_percent[p]) demand_percent[p] = 70;
      end
      "isolation": begin
        set_ports(5, 8, 9, 10);
        set_bucket(8, 512, 64);
        set_bucket(9, 300, 100);
        ready_percent = 90;
      end
      "shared": begin
        set_ports(2, 2, 2, 2);
        set_bucket(2, 256, 64);
      end
      "refill_same": begin
        set_ports(11, 11, 11, 12);
        set_bucket(11, 4, 200);
        set_bucket(12, 0, 100);
      end
      "random", "reset_midtraffic": begin
        random_tenants = 1'b1;
        random_buckets();
        ready_percent = 80;
      end
      default: begin
        $fatal(1, "unknown test %s", name);
      end
    endcase
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "rate";
    end
    cycle_limit = 200000;
    stimulus_on = 1'b1;
    present_at_release = 1'b0;
    first_cycle_admitted = 0;
    rst_n = 1'b0;
    configure(test_name);
    reset_block(5);

    case (test_name)
      "rate", "rate_backpressure": run_rate();
      "depth": run_depth();
      "unregulated": run_unregulated();
      "isolation": run_isolation();
      "shared": run_shared();
      "refill_same": run_refill_same();
      "random": run_random();
      "reset_midtraffic": run_reset_midtraffic();
      default: ;
    endcase

    for (int p = 0; p < int'(NUM_DEV_PORTS); p++) begin
      $display("port %0d: %0d admitted, %0d sent", p, admitted_port[p], sent_port[p]);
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
