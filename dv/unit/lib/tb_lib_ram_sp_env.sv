// One-port RAM stimulus against an associative array.
module tb_lib_ram_sp_env #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 1024
) (
    input logic clk
);

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic en;
  logic we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[int unsigned];
  int unsigned errors;
  int unsigned checked_reads;

  // Read issued at the previous edge, and the data rdata must show now
  logic pending_read;
  logic expect_known;
  logic [WIDTH-1:0] expected;

  akm_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    errors = 0;
    checked_reads = 0;
    pending_read = 1'b0;
    expect_known = 1'b0;
    expected = '0;
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR %m: %s", message);
  endtask

  // Random accesses over a small address window so reads hit written words
  task automatic run(input int unsigned cycles, input int unsigned window);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      en <= ($urandom_range(99) < 70);
      we <= ($urandom_range(99) < 40);
      addr <= ADDR_WIDTH'($urandom_range(window - 1));
      wdata <= WIDTH'({$urandom(), $urandom()});
      @(posedge clk);
      check_edge();
    end
    en <= 1'b0;
  endtask

  task automatic check_edge();
    int unsigned index = int'(addr);

    // Data from the read one edge back, or held data
    if (expect_known) begin
      if (rdata != expected) begin
        fail($sformatf("rdata %h, expected %h", rdata, expected));
      end
      if (pending_read) begin
        checked_reads++;
      end
    end

    pending_read = 1'b0;
    if (en && !we) begin
      pending_read = 1'b1;
      expect_known = model.exists(index);
      if (expect_known) begin
        expected = model[index];
      end
    end
    if (en && we) begin
      model[index] = wdata;
    end
  endtask

endmodule
