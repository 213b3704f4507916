// Testbench of the migration token buckets
module tb_mig_bucket;
  import akm_pkg::*;

  localparam longint RATE_PERIOD = 256;
  localparam longint PAGE = 64;
  localparam longint FULL_PAGE = PAGE * RATE_PERIOD;

  logic clk;
  logic rst_n;
  string test_name;
  longint unsigned cycle;
  longint unsigned cycle_limit;
  int unsigned errors;

  akm_bucket_rate_t [NUM_TENANTS-1:0] rate;
  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] depth;
  logic charge_valid;
  logic [TENANT_W-1:0] charge_tenant;
  logic refund_valid;
  logic [TENANT_W-1:0] refund_tenant;
  logic [NUM_TENANTS-1:0] tokens_ok;

  akm_mig_bucket u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rate(rate),
      .depth(depth),
      .charge_valid(charge_valid),
      .charge_tenant(charge_tenant),
      .refund_valid(refund_valid),
      .refund_tenant(refund_tenant),
      .tokens_ok(tokens_ok)
  );

  // Engine stand-in
  logic [NUM_TENANTS-1:0] asking;
  int unsigned refund_percent;
  int unsigned charges[NUM_TENANTS];
  int unsigned owed[NUM_TENANTS];
  int unsigned pointer;

  // Reference buckets in 256ths of a token
  longint model_level[NUM_TENANTS];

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

  function automatic longint full_of(int tenant);
    return ((depth[tenant] < TOKEN_W'(PAGE)) ? PAGE : longint'(depth[tenant])) * RATE_PERIOD;
  endfunction

  // The engine starts at most one operation per cycle, round robin over the
  // tenants that ask and whose bucket shows 64 tokens. Its drives change one
  // time unit after the edge.
  always @(posedge clk) begin
    #1;
    charge_valid <= 1'b0;
    refund_valid <= 1'b0;
    if (rst_n) begin
      for (int i = 0; i < int'(NUM_TENANTS); i++) begin
        int t;
        t = (pointer + i) % NUM_TENANTS;
        if (asking[t] && tokens_ok[t]) begin
          charge_valid <= 1'b1;
          charge_tenant <= TENANT_W'(t);
          pointer = t + 1;
          break;
        end
      end
      if ($urandom_range(99) < refund_percent) begin
        int t;
        t = $urandom_range(NUM_TENANTS - 1);
        if (owed[t] != 0) begin
          owed[t]--;
          refund_valid <= 1'b1;
          refund_tenant <= TENANT_W'(t);
        end
      end
    end
  end

  // Reference model of the rule in the register specification: a bucket
  // gains RATE 256ths of a token per cycle up to max(DEPTH, 64) tokens, a
  // start takes 64 and a refund gives 64 back, a zero rate keeps it full, and
  // reset and every write of its registers fill it. A start may only take
  // tokens that the model bucket holds.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < int'(NUM_TENANTS); t++) begin
        model_level[t] = full_of(t);
      end
    end else begin
      // The bucket may show fewer tokens than the model for a short while,
      // because the fraction's carry lands a cycle late, but never far fewer
      for (int t = 0; t < int'(NUM_TENANTS); t++) begin
        if (!tokens_ok[t] && model_level[t] >= (PAGE + 3) * RATE_PERIOD
            + 2 * longint'(rate[t].rate)) begin
          fail($sformatf("tenant %0d shows no 64 tokens with %0.2f in the model", t,
                         real'(model_level[t]) / real'(RATE_PERIOD)));
        end
      end

      for (int t = 0; t < int'(NUM_TENANTS); t++) begin
        bit charged;
        bit refunded;
        longint full;
        charged = charge_valid && (charge_tenant == TENANT_W'(t));
        refunded = refund_valid && (refund_tenant == TENANT_W'(t));
        full = full_of(t);
        if (charged) begin
          charges[t]++;
          owed[t]++;
          if (rate[t].rate != 0 && model_level[t] < FULL_PAGE) begin
            fail($sformatf("tenant %0d started with %0.2f tokens", t,
                           real'(model_level[t]) / real'(RATE_PERIOD)));
          end
        end
        if (rate[t].rate == 0) begin
          model_level[t] = full;
        end else begin
          if (rate[t].refill) begin
            model_level[t] = full;
          end else begin
            model_level[t] += longint'(rate[t].rate);
          end
          if (charged) model_level[t] -= FULL_PAGE;
          if (refunded) model_level[t] += FULL_PAGE;
          if (model_level[t] > full) model_level[t] = full;
          if (model_level[t] < 0) model_level[t] = 0;
        end
      end
    end
  end

  task automatic run(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // A register write, seen by the bucket in the next cycle with its strobe
  task automatic write_bucket(input int tenant, input int unsigned new_rate,
                              input int unsigned new_depth);
    @(posedge clk);
    #2;
    rate[tenant].rate = TOKEN_W'(new_rate);
    rate[tenant].refill = 1'b1;
    depth[tenant] = TOKEN_W'(new_depth);
    @(posedge clk);
    #2;
    rate[tenant].refill = 1'b0;
  endtask

  task automatic apply_reset(input int unsigned cycles);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    run(cycles);
    #2;
    rst_n = 1'b1;
  endtask

  // Tenant 5 at rate 1 and depth 256 drains its bucket. A write of tenant 6's
  // unchanged values leaves tenant 5 empty, and a write of its own unchanged
  // values gives it four starts at once.
  task automatic test_refill_same();
    int unsigned earlier;
    write_bucket(5, 1, 256);
    write_bucket(6, 3, 128);
    asking[5] = 1'b1;
    run(200);
    if (charges[5] != 4) begin
      fail($sformatf("tenant 5 made %0d starts from a full bucket of 256, expected 4",
                     charges[5]));
    end

    earlier = charges[5];
    write_bucket(6, 3, 128);
    run(20);
    if (charges[5] != earlier) begin
      fail($sformatf("tenant 5 made %0d starts after a write of tenant 6", charges[5] - earlier));
    end

    earlier = charges[5];
    write_bucket(5, 1, 256);
    run(12);
    $display("tenant 5: %0d starts in the 12 cycles after a write of its unchanged values",
             charges[5] - earlier);
    if (charges[5] - earlier != 4) begin
      fail($sformatf("tenant 5 made %0d starts after its refill, expected 4",
                     charges[5] - earlier));
    end

    // Once more after the bucket has drained again
    run(400);
    earlier = charges[5];
    write_bucket(5, 1, 256);
    run(12);
    if (charges[5] - earlier != 4) begin
      fail($sformatf("tenant 5 made %0d starts after its second refill, expected 4",
                     charges[5] - earlier));
    end
  endtask

  // Tenants that always ask get their rate over 60,000 cycles
  task automatic test_rate();
    int unsigned tenants[4] = '{1, 4, 9, 14};
    int unsigned rates[4] = '{256, 700, 64, 1500};
    int unsigned depths[4] = '{64, 200, 0, 640};
    int unsigned start[4];
    longint unsigned window;
    window = 60000;
    foreach (tenants[i]) begin
      write_bucket(tenants[i], rates[i], depths[i]);
      asking[tenants[i]] = 1'b1;
    end
    run(1000);
    foreach (tenants[i]) start[i] = charges[tenants[i]];
    run(int'(window));
    foreach (tenants[i]) begin
      real budget;
      int unsigned count;
      count = charges[tenants[i]] - start[i];
      budget = real'(rates[i]) * real'(window) / real'(RATE_PERIOD) / real'(PAGE);
      $display("tenant %0d: %0d starts in %0d cycles, rate %0d gives %0.1f", tenants[i], count,
               window, rates[i], budget);
      if (real'(count) < budget - 2.0) begin
        fail($sformatf("tenant %0d: %0d starts, below its budget of %0.1f", tenants[i], count,
                       budget));
      end
    end
  endtask

  // Random rates, depths, demand, refunds and rewrites, some of unchanged
  // values, and resets
  task automatic test_random();
    for (int round = 0; round < 40; round++) begin
      int t;
      t = $urandom_range(NUM_TENANTS - 1);
      case ($urandom_range(3))
        0: write_bucket(t, 0, $urandom_range(300));
        1: write_bucket(t, $urandom_range(40, 1), $urandom_range(400));
        2: write_bucket(t, rate[t].rate, depth[t]);
        default: write_bucket(t, $urandom_range(4000, 64), $urandom_range(2000));
      endcase
      asking = NUM_TENANTS'({$urandom, $urandom});
      refund_percent = $urandom_range(20);
      run($urandom_range(3000, 100));
      if (round % 10 == 9) begin
        apply_reset($urandom_range(3, 1));
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    cycle_limit = 1000000;
    rate = '0;
    depth = '0;
    asking = '0;
    refund_percent = 0;
    pointer = 0;
    charge_valid = 1'b0;
    charge_tenant = '0;
    refund_valid = 1'b0;
    refund_tenant = '0;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "refill_same";
    end
    run(4);
    #2;
    rst_n = 1'b1;

    case (test_name)
      "refill_same": test_refill_same();
      "rate": test_rate();
      "random": test_random();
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
