// Checker bound to every akm_ram_sp.
module akm_ram_sp_chk #(
    parameter int unsigned DEPTH = 1024,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                  clk,
    input logic                  en,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] addr
);

  // The RAM has no reset, so these hold from the first edge on. An X enable
  // makes the antecedent vacuous, which covers the cycles before reset.
  access_known :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else $error("%m: access with X control");

  // Address range, only reachable when DEPTH is not a power of two
  if (DEPTH < (2 ** ADDR_WIDTH)) begin : g_range
    address_in_range :
    assert property (@(posedge clk) en |-> int'(addr) < int'(DEPTH))
    else $error("%m: address %0d past depth %0d", addr, DEPTH);
  end

endmodule

bind akm_ram_sp akm_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_akm_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
