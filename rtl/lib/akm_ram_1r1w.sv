// Two-port RAM wrapper: one read and one write port, one-cycle read.
// A read and a write of one address in the same cycle leave rdata undefined
// in the macro. The behavioural body returns the old data, and users bypass
// the write data themselves. A layout build with AKM_ASAP7_MACROS places
// arrays over 4,096 bits in fakeregfile_64x64 macros, tiled by 64-bit columns
// and 64-word rows. FORCE_MACRO puts a smaller array in macros as well, for
// narrow tables that would otherwise cost thousands of flops and muxes.
module akm_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter bit FORCE_MACRO = 1'b0,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] waddr,
    input  logic [     WIDTH-1:0] wdata,
    input  logic                  re,
    input  logic [ADDR_WIDTH-1:0] raddr,
    output logic [     WIDTH-1:0] rdata
);

`ifdef AKM_ASAP7_MACROS
  localparam bit UseMacro = FORCE_MACRO || (WIDTH * DEPTH > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned MacroDepth = 64;
    localparam int unsigned MacroAddrWidth = 6;
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Columns*MacroWidth-1:0] wide_wdata;
    logic [Columns*MacroWidth-1:0] row_rdata[Rows];
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] read_row_q;

    assign wide_wdata = (Columns * MacroWidth)'(wdata);
    if (Rows > 1) begin : g_rows
      assign write_row = RowWidth'(waddr >> MacroAddrWidth);
      assign read_row  = RowWidth'(raddr >> MacroAddrWidth);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row_index = 0; row_index < Rows; row_index++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        fakeregfile_64x64 u_macro (
            .wclk(clk),
            .wen_in(we && (write_row == RowWidth'(row_index))),
            .waddr_in(MacroAddrWidth'(waddr)),
            .wdata_in(wide_wdata[column*MacroWidth+:MacroWidth]),
            .wmask_in({MacroWidth{1'b1}}),
            .rclk(clk),
            .ren_in(re && (read_row == RowWidth'(row_index))),
            .raddr_in(MacroAddrWidth'(raddr)),
            .rdata_out(row_rdata[row_index][column*MacroWidth+:MacroWidth])
        );
      end
    end

    assign rdata = WIDTH'(row_rdata[read_row_q]);
  end else begin : g_behavioural
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        memory[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= memory[raddr];
      end
    end
  end

endmodule
