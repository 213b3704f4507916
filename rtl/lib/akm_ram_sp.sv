// One-port RAM wrapper: one-cycle read, no write mask, contents not reset.
// A layout build with AKM_ASAP7_MACROS places arrays over 4,096 bits in
// fakeram7 macros, tiled by 256-bit columns and 64- or 256-word rows. All
// other arrays, and every simulation build, use the behavioural body.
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

`ifdef AKM_ASAP7_MACROS
  localparam bit UseMacro = (WIDTH * DEPTH > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    localparam int unsigned MacroWidth = 256;
    localparam int unsigned MacroDepth = (DEPTH <= 64) ? 64 : 256;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Columns*MacroWidth-1:0] wide_wdata;
    logic [Columns*MacroWidth-1:0] row_rdata[Rows];
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row;

    assign wide_wdata = (Columns * MacroWidth)'(wdata);
    assign macro_addr = MacroAddrWidth'(addr);
    if (Rows > 1) begin : g_rows
      assign row = RowWidth'(addr >> MacroAddrWidth);
    end else begin : g_one_row
      assign row = '0;
    end

    // Output row select follows the read by one cycle
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    for (genvar row_index = 0; row_index < Rows; row_index++) begin : g_row
      logic row_enable;

      assign row_enable = en && (row == RowWidth'(row_index));
      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (MacroDepth == 64) begin : g_small
          fakeram7_64x256 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wide_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out(row_rdata[row_index][column*MacroWidth+:MacroWidth])
          );
        end else begin : g_large
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wide_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out(row_rdata[row_index][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    assign rdata = WIDTH'(row_rdata[read_row]);
  end else begin : g_behavioural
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
  end

endmodule
