// Testbench for the common library modules.
module tb_lib;

  logic clk;
  logic rst_n;
  int unsigned cycle_count;
  int unsigned cycle_limit;
  string test_name;

  tb_lib_fifo_env #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_fifo_depth1 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_lib_fifo_env #(
      .WIDTH(16),
      .DEPTH(4)
  ) u_fifo_depth4 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_lib_fifo_env #(
      .WIDTH(12),
      .DEPTH(5)
  ) u_fifo_depth5 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_lib_fifo_env #(
      .WIDTH(32),
      .DEPTH(16)
  ) u_fifo_depth16 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_lib_arb_env #(
      .N(1)
  ) u_arb1 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_lib_arb_env #(
      .N(3)
  ) u_arb3 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_lib_arb_env #(
      .N(4)
  ) u_arb4 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_lib_arb_env #(
      .N(8)
  ) u_arb8 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_lib_ram_sp_env #(
      .WIDTH(32),
      .DEPTH(1024)
  ) u_ram_sp_1024 (
      .clk(clk)
  );

  tb_lib_ram_sp_env #(
      .WIDTH(20),
      .DEPTH(48)
  ) u_ram_sp_48 (
      .clk(clk)
  );

  tb_lib_ram_1r1w_env #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_ram_1r1w_64 (
      .clk(clk)
  );

  tb_lib_ram_1r1w_env #(
      .WIDTH(9),
      .DEPTH(20)
  ) u_ram_1r1w_20 (
      .clk(clk)
  );

  // Clock and cycle watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > cycle_limit) begin
      $display("ERROR watchdog: no result after %0d cycles", cycle_limit);
      $fatal(1);
    end
  end

  task automatic apply_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic int unsigned total_errors();
    return u_fifo_depth1.errors + u_fifo_depth4.errors + u_fifo_depth5.errors
        + u_fifo_depth16.errors + u_arb1.errors + u_arb3.errors + u_arb4.errors
        + u_arb8.errors + u_ram_sp_1024.errors + u_ram_sp_48.errors
        + u_ram_1r1w_64.errors + u_ram_1r1w_20.errors;
  endfunction

  int unsigned test_errors;

  task automatic require(input bit condition, input string message);
    if (!condition) begin
      test_errors++;
      $display("ERROR %s", message);
    end
  endtask

  // FIFO traffic in three mixes: balanced, filling and draining
  task automatic fifo_mix(input int unsigned push_percent, input int unsigned pop_percent,
                          input int unsigned cycles);
    u_fifo_depth1.push_percent  = push_percent;
    u_fifo_depth1.pop_percent   = pop_percent;
    u_fifo_depth4.push_percent  = push_percent;
    u_fifo_depth4.pop_percent   = pop_percent;
    u_fifo_depth5.push_percent  = push_percent;
    u_fifo_depth5.pop_percent   = pop_percent;
    u_fifo_depth16.push_percent = push_percent;
    u_fifo_depth16.pop_percent  = pop_percent;
    fork
      u_fifo_depth1.run(cycles);
      u_fifo_depth4.run(cycles);
      u_fifo_depth5.run(cycles);
      u_fifo_depth16.run(cycles);
    join
  endtask

  task automatic test_fifo_random();
    fifo_mix(50, 50, 3000);
    fifo_mix(90, 30, 2000);
    fifo_mix(30, 90, 2000);
    fifo_mix(100, 100, 1000);
    require(u_fifo_depth1.full_cycles > 0, "depth 1 FIFO never filled");
    require(u_fifo_depth4.full_cycles > 0, "depth 4 FIFO never filled");
    require(u_fifo_depth5.full_cycles > 0, "depth 5 FIFO never filled");
    require(u_fifo_depth16.full_cycles > 0, "depth 16 FIFO never filled");
    require(u_fifo_depth5.pops > 2000, "depth 5 FIFO moved too few words");
    $display("fifo_random: depth 5 pushed %0d, popped %0d, full for %0d cycles",
             u_fifo_depth5.pushes, u_fifo_depth5.pops, u_fifo_depth5.full_cycles);
  endtask

  // Reset in mid-traffic, then traffic from the first cycle after it
  task automatic test_fifo_reset();
    for (int round = 0; round < 4; round++) begin
      fork
        fifo_mix(70, 40, 200);
        begin
          repeat (150 + $urandom_range(40)) @(posedge clk);
          apply_reset(1 + $urandom_range(3));
        end
      join
    end
    fifo_mix(50, 50, 500);
    require(u_fifo_depth5.pops > 300, "depth 5 FIFO moved too few words");
  endtask

  task automatic test_arb_round_robin();
    fork
      u_arb1.run_random(4000);
      u_arb3.run_random(4000);
      u_arb4.run_random(4000);
      u_arb8.run_random(4000);
    join
    require(u_arb8.longest_wait <= 7,
            "eight-way arbiter passed a requester over more than 7 times");
    require(u_arb3.longest_wait <= 2,
            "three-way arbiter passed a requester over more than 2 times");
    require(u_arb8.longest_wait > 0, "eight-way arbiter never made a requester wait");
  endtask

  // With every requester asking, each must get exactly its share
  task automatic test_arb_fairness();
    u_arb3.clear_counts();
    u_arb8.clear_counts();
    fork
      u_arb3.run_saturated(300);
      u_arb8.run_saturated(800);
    join
    for (int i = 0; i < 3; i++) begin
      require(u_arb3.served[i] == 100, $sformatf(
              "three-way: requester %0d served %0d of 100", i, u_arb3.served[i]));
    end
    for (int i = 0; i < 8; i++) begin
      require(u_arb8.served[i] == 100, $sformatf(
              "eight-way: requester %0d served %0d of 100", i, u_arb8.served[i]));
    end
    test_arb_round_robin();
  endtask

  task automatic test_ram_sp_random();
    fork
      u_ram_sp_1024.run(6000, 64);
      u_ram_sp_48.run(6000, 48);
    join
    u_ram_sp_1024.run(4000, 1024);
    require(u_ram_sp_1024.checked_reads > 1000, "one-port RAM: too few reads checked");
    require(u_ram_sp_48.checked_reads > 1000, "48-word RAM: too few reads checked");
  endtask

  task automatic test_ram_1r1w_random();
    fork
      u_ram_1r1w_64.run(6000);
      u_ram_1r1w_20.run(6000);
    join
    require(u_ram_1r1w_64.checked_reads > 1000, "two-port RAM: too few reads checked");
    require(u_ram_1r1w_20.checked_reads > 1000, "20-word RAM: too few reads checked");
    require(u_ram_1r1w_20.collisions > 0, "20-word RAM: no same-address read and write");
  endtask

  initial begin
    rst_n = 1'b0;
    cycle_count = 0;
    test_errors = 0;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "";
    end
    if (!$value$plusargs("CYCLE_LIMIT=%d", cycle_limit)) begin
      cycle_limit = 100000;
    end

    apply_reset(5);
    @(posedge clk);

    if (test_name == "fifo_random") begin
      test_fifo_random();
    end else if (test_name == "fifo_reset") begin
      test_fifo_reset();
    end else if (test_name == "arb_round_robin") begin
      test_arb_round_robin();
    end else if (test_name == "arb_fairness") begin
      test_arb_fairness();
    end else if (test_name == "ram_sp_random") begin
      test_ram_sp_random();
    end else if (test_name == "ram_1r1w_random") begin
      test_ram_1r1w_random();
    end else begin
      $display("ERROR unknown test '%s'", test_name);
      $fatal(1);
    end

    repeat (2) @(posedge clk);
    if (total_errors() + test_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total_errors() + test_errors);
    end
    $finish;
  end

endmodule
