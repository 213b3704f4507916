// Layout top of device port 0 with flat ports

module akm_ingress_pnr
  import akm_pkg::*;
  import akm_pnr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input akm_cfg_t cfg,

    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awlock,
    input  logic [           3:0] s_axi_awcache,
    input  logic [           2:0] s_axi_awprot,
    input  logic [           3:0] s_axi_awqos,
    input  logic [AXI_USER_W-1:0] s_axi_awuser,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [    DATA_W-1:0] s_axi_wdata,
    input  logic [    STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [ AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    input  logic [           3:0] s_axi_arqos,
    input  logic [AXI_USER_W-1:0] s_axi_aruser,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [    DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    output akm_line_req_forward_t req_forward,
    input logic req_ready,
    input akm_dev_rsp_forward_t [NUM_BANKS-1:0] rsp_forward,
    output akm_fault_forward_t fault_forward
);

  akm_cfg_if cfg_if ();
  akm_line_req_if req_if ();
  akm_dev_rsp_if rsp_if[NUM_BANKS] ();
  akm_fault_if fault_if ();

  // Inputs
  assign cfg_if.cfg   = cfg;
  assign req_if.ready = req_ready;
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign rsp_if[bank].rd_valid = rsp_forward[bank].rd_valid;
    assign rsp_if[bank].wr_valid = rsp_forward[bank].wr_valid;
    for (genvar port = 0; port < NUM_DEV_PORTS; port++) begin : g_port
      assign rsp_if[bank].rd[port] = rsp_forward[bank].rd[port];
      assign rsp_if[bank].wr[port] = rsp_forward[bank].wr[port];
    end
  end

  // Outputs
  assign req_forward.valid = req_if.valid;
  assign req_forward.req = req_if.req;
  assign fault_forward.valid = fault_if.valid;
  assign fault_forward.fault = fault_if.fault;

  akm_ingress #(
      .PORT(0)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_if),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awuser(s_axi_awuser),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_aruser(s_axi_aruser),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .req(req_if),
      .rsp(rsp_if),
      .fault(fault_if)
  );

endmodule
