// Two-port RAM stimulus against an associative array.
module tb_lib_ram_1r1w_env #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input logic clk
);

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic we;
  logic [ADDR_WIDTH-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic re;
  logic [ADDR_WIDTH-1:0] raddr;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[int unsigned];
  int unsigned errors;
  int unsigned checked_reads;
  int unsigned collisions;

  logic pending_read;
  logic expect_known;
  logic [WIDTH-1:0] expected;

  akm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .we(we),
      .waddr(waddr),
      .wdata(wdata),
      .re(re),
      .raddr(raddr),
      .rdata(rdata)
  );

  initial begin
    we = 1'b0;
    waddr = '0;
    wdata = '0;
    re = 1'b0;
    raddr = '0;
    errors = 0;
    checked_reads = 0;
    collisions = 0;
    pending_read = 1'b0;
    expect_known = 1'b0;
    expected = '0;
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR %m: %s", message);
  endtask

  task automatic run(input int unsigned cycles);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      we <= ($urandom_range(99) < 50);
      re <= ($urandom_range(99) < 60);
      waddr <= ADDR_WIDTH'($urandom_range(DEPTH - 1));
      raddr <= ADDR_WIDTH'($urandom_range(DEPTH - 1));
      wdata <= WIDTH'({$urandom(), $urandom()});
      @(posedge clk);
      check_edge();
    end
    we <= 1'b0;
    re <= 1'b0;
  endtask

  task automatic check_edge();
    int unsigned read_index = int'(raddr);
    int unsigned write_index = int'(waddr);

    if (expect_known) begin
      if (rdata != expected) begin
        fail($sformatf("rdata %h, expected %h", rdata, expected));
      end
      if (pending_read) begin
        checked_reads++;
      end
    end

    // A read that meets a write to its address returns undefined data, so
    // we stop checking until the next clean read.
    pending_read = 1'b0;
    if (re) begin
      pending_read = 1'b1;
      if (we && waddr == raddr) begin
        collisions++;
        expect_known = 1'b0;
      end else begin
        expect_known = model.exists(read_index);
        if (expect_known) begin
          expected = model[read_index];
        end
      end
    end
    if (we) begin
      model[write_index] = wdata;
    end
  endtask

endmodule
