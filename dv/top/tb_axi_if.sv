// AXI4 port seen from the testbench, device side or memory side
interface tb_axi_if
  import akm_pkg::*;
(
    input logic clk
);

  logic [MEM_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [AXI_USER_W-1:0] awuser;
  logic awvalid;
  logic awready;

  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;

  logic [MEM_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  logic [MEM_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [AXI_USER_W-1:0] aruser;
  logic arvalid;
  logic arready;

  logic [MEM_ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

endinterface
