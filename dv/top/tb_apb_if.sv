// APB3 register port, plus the clock and reset the tests drive
interface tb_apb_if
  import akm_pkg::*;
(
    input logic clk
);

  logic rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

endinterface
