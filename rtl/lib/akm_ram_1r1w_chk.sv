// Checker bound to every akm_ram_1r1w.
module akm_ram_1r1w_chk #(
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                  clk,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] waddr,
    input logic                  re,
    input logic [ADDR_WIDTH-1:0] raddr
);

  // The RAM has no reset, so these hold from the first edge on. An X enable
  // makes the antecedent vacuous, which covers the cycles before reset.
  write_known :
  assert property (@(posedge clk) we |-> !$isunknown(waddr))
  else $error("%m: write with X address");

  read_known :
  assert property (@(posedge clk) re |-> !$isunknown(raddr))
  else $error("%m: read with X address");

  // Address range, only reachable when DEPTH is not a power of two
  if (DEPTH < (2 ** ADDR_WIDTH)) begin : g_range
    write_in_range :
    assert property (@(posedge clk) we |-> int'(waddr) < int'(DEPTH))
    else $error("%m: write address %0d past depth %0d", waddr, DEPTH);

    read_in_range :
    assert property (@(posedge clk) re |-> int'(raddr) < int'(DEPTH))
    else $error("%m: read address %0d past depth %0d", raddr, DEPTH);
  end

endmodule

bind akm_ram_1r1w akm_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_akm_ram_1r1w_chk (
    .clk(clk),
    .we(we),
    .waddr(waddr),
    .re(re),
    .raddr(raddr)
);
