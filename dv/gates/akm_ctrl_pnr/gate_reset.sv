// Reset of the control netlist from X, run in Icarus
module gate_reset;
  import akm_pkg::*;
  import akm_pnr_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CFG_W = $bits(akm_cfg_t);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = -1;
  int unsigned unknown_count = 0;

  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic [APB_DATA_W-1:0] apb_pwdata = '0;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;
  logic [NUM_HOST_PORTS-1:0] hl_link_up;
  logic [NUM_HOST_PORTS-1:0] hl_host_ready = '1;
  logic [CFG_W-1:0] cfg;
  akm_bank_stat_forward_t [NUM_BANKS-1:0] stat_forward;
  akm_line_req_forward_t [NUM_BANKS-1:0] probe_forward;
  logic [NUM_BANKS-1:0] probe_ready = '1;
  akm_fault_forward_t [NUM_FAULT_SOURCES-1:0] fault_forward;
  logic flip_cmd_valid;
  logic [PAGE_W-1:0] flip_cmd_page;
  logic flip_cmd_to_device;
  logic [TENANT_W-1:0] flip_cmd_tenant;
  logic drain_ready;
  logic drain_done;

  akm_ctrl_pnr u_gate (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .hl_link_up        (hl_link_up),
      .hl_host_ready     (hl_host_ready),
      .cfg               (cfg),
      .stat_forward      (stat_forward),
      .hot_stat_forward  (akm_hot_stat_forward_t'({3'd1, 3'd0, 1'b1})),
      .mig_stat_forward  ('0),
      .frame_stat_forward(akm_frame_stat_forward_t'({FRAME_COUNT_W'(100), 1'b1})),
      .probe_forward     (probe_forward),
      .probe_ready       (probe_ready),
      .fault_forward     (fault_forward),
      .flip_cmd_valid    (flip_cmd_valid),
      .flip_cmd_ready    (1'b1),
      .flip_cmd_page     (flip_cmd_page),
      .flip_cmd_to_device(flip_cmd_to_device),
      .flip_cmd_tenant   (flip_cmd_tenant),
      .flip_cmd_done     (1'b0),
      .flip_cmd_err      (1'b0),
      .drain_valid       (1'b0),
      .drain_ready       (drain_ready),
      .drain_page        ('0),
      .drain_to_device   (1'b0),
      .drain_done        (drain_done)
  );

  always #1 clk = ~clk;

  // Statistics and faults with known values, active once reset ends. Icarus
  // takes only constant indices into struct arrays, hence the loops.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign stat_forward[bank].hit = rst_n && ((cycle + bank) % 3 == 0);
    assign stat_forward[bank].miss = rst_n && ((cycle + bank) % 5 == 0);
    assign stat_forward[bank].tenant = TENANT_W'(cycle + bank);
    assign stat_forward[bank].probe_done = rst_n && ((cycle + bank) % 4 == 0);
    assign stat_forward[bank].init_done = rst_n;
  end

  for (genvar source = 0; source < NUM_FAULT_SOURCES; source++) begin : g_fault
    assign fault_forward[source].valid = rst_n && ((cycle + source) % 23 == 0);
    assign fault_forward[source].fault = {4'd1, FAULT_SRC_W'(source), TENANT_W'(source),
                                          LINE_ADDR_W'(cycle)};
  end

  // A control output must be known on every cycle after reset, and read
  // data and probe requests on the cycles that qualify them
  task automatic check(string name, logic value);
    if ($isunknown(value)) begin
      $display("X control output %s, cycle %0d after reset", name, cycle);
      unknown_count++;
    end
  endtask

  always @(negedge clk) begin
    if (cycle >= 0) begin
      check("apb_pready", apb_pready);
      check("apb_pslverr", apb_pslverr);
      check("irq", irq);
      for (int port = 0; port < NUM_HOST_PORTS; port++) begin
        check($sformatf("hl_link_up[%0d]", port), hl_link_up[port]);
      end
      for (int bit_index = 0; bit_index < CFG_W; bit_index++) begin
        check($sformatf("cfg[%0d]", bit_index), cfg[bit_index]);
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        check($sformatf("probe_forward[%0d].valid", bank), probe_forward[bank].valid);
        if (probe_forward[bank].valid === 1'b1 && $isunknown(probe_forward[bank].req)) begin
          check($sformatf("probe_forward[%0d].req", bank), 1'bx);
        end
      end
      check("flip_cmd_valid", flip_cmd_valid);
      if (flip_cmd_valid === 1'b1 && $isunknown({flip_cmd_page, flip_cmd_to_device, flip_cmd_tenant})) begin
        check("flip_cmd fields", 1'bx);
      end
      check("drain_ready", drain_ready);
      check("drain_done", drain_done);
      if (apb_psel && apb_penable && apb_pready === 1'b1 && !apb_pwrite && $isunknown(apb_prdata)) begin
        check($sformatf("apb_prdata of 0x%04h", apb_paddr), 1'bx);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
    end
  end

  task automatic apb(logic write, logic [APB_ADDR_W-1:0] address, logic [APB_DATA_W-1:0] data);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= address;
    apb_pwdata <= data;
    @(posedge clk);
    apb_penable <= 1'b1;
    do @(posedge clk); while (apb_pready !== 1'b1);
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  // Register reads, a range flush and a bias flip after release
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int address = 'h0000; address <= 'h00B4; address += 4) begin
      apb(1'b0, APB_ADDR_W'(address), '0);
    end
    apb(1'b1, 16'h0034, 32'h7);
    apb(1'b1, 16'h0060, 32'h0);
    apb(1'b1, 16'h0064, 32'h40);
    apb(1'b1, 16'h0068, 32'h1);
    apb(1'b1, 16'h0080, 32'h5);
    apb(1'b1, 16'h0084, 32'h3);
    for (int address = 'h1000; address < 'h1080; address += 4) begin
      apb(1'b0, APB_ADDR_W'(address), '0);
    end
    repeat (200) @(posedge clk);
    for (int address = 'h0000; address <= 'h00B4; address += 4) begin
      apb(1'b0, APB_ADDR_W'(address), '0);
    end

    if (unknown_count == 0) begin
      $display("RESET CHECK PASSED");
    end else begin
      $display("RESET CHECK FAILED: %0d unknown control outputs", unknown_count);
    end
    $finish;
  end

endmodule
