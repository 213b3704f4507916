// One-port RAM wrapper in the style of the ASAP7 fakeram (no write mask).
// A read returns data one cycle after en with we low, and rdata holds its
// value in every other cycle. The body is a behavioural array for simulation
// and for layout builds of arrays up to 4,096 bits.
module akm_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 1024,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        memory[addr] <= wdata;
      end else begin
        rdata <= memory[addr];
      end
    end
  end

endmodule
