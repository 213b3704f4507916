// Reset of the regulator netlist from X, run in Icarus
module gate_reset;
  import akm_pkg::*;
  import akm_pnr_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  akm_cfg_t cfg;
  akm_line_req_forward_t [NUM_DEV_PORTS-1:0] in_forward;
  logic [NUM_DEV_PORTS-1:0] in_ready;
  akm_line_req_forward_t [NUM_DEV_PORTS-1:0] out_forward;
  logic [NUM_DEV_PORTS-1:0] out_ready;

  akm_ingress_regulator_pnr u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .in_forward (in_forward),
      .in_ready   (in_ready),
      .out_forward(out_forward),
      .out_ready  (out_ready)
  );

  always #1 clk = ~clk;

  int unsigned unknown_count = 0;

  task automatic check(string name, logic value, int cycle);
    if ($isunknown(value)) begin
      $display("X control output %s, cycle %0d after reset", name, cycle);
      unknown_count++;
    end
  endtask

  // Every input is known from the start. Even tenants are regulated, so the
  // bucket levels and the round-robin pointers decide the grants.
  akm_bucket_rate_t [NUM_TENANTS-1:0] ingress_rate;
  logic [NUM_DEV_PORTS-1:0] in_valid = '0;
  logic [NUM_DEV_PORTS-1:0][TENANT_W-1:0] in_tenant = '0;
  logic [NUM_DEV_PORTS-1:0][LINE_ADDR_W-1:0] in_line = '0;

  // Icarus takes only constant indices into struct arrays, hence the loops
  for (genvar tenant = 0; tenant < NUM_TENANTS; tenant++) begin : g_tenant
    assign ingress_rate[tenant] = {1'b0, (tenant % 2 == 0) ? TOKEN_W'(40 + tenant) : TOKEN_W'(0)};
  end

  always_comb begin
    cfg = '0;
    cfg.ingress_rate = ingress_rate;
    cfg.ingress_depth = {NUM_TENANTS{TOKEN_W'(64)}};
  end

  for (genvar port = 0; port < NUM_DEV_PORTS; port++) begin : g_port
    akm_line_req_t req;

    always_comb begin
      req = '0;
      req.tenant = in_tenant[port];
      req.line = in_line[port];
    end

    assign in_forward[port].valid = in_valid[port];
    assign in_forward[port].req = req;
  end

  initial begin
    out_ready = '1;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // Requests from every port after release
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      for (int port = 0; port < NUM_DEV_PORTS; port++) begin
        in_valid[port] = ((cycle + port) % 3) != 0;
        in_tenant[port] = TENANT_W'(cycle + 2 * port);
        in_line[port] = LINE_ADDR_W'(cycle * 4 + port);
        out_ready[port] = ((cycle + port) % 5) != 0;
      end

      @(negedge clk);
      for (int port = 0; port < NUM_DEV_PORTS; port++) begin
        check($sformatf("in_ready[%0d]", port), in_ready[port], cycle);
        check($sformatf("out_forward[%0d].valid", port), out_forward[port].valid, cycle);
      end
      @(posedge clk);
    end

    if (unknown_count == 0) begin
      $display("RESET CHECK PASSED");
    end else begin
      $display("RESET CHECK FAILED: %0d unknown control outputs", unknown_count);
    end
    $finish;
  end

endmodule
