// Top-level testbench around akm_top
module tb_top;
  import akm_pkg::*;
  import tb_top_pkg::*;

  logic clk;
  string test_name;
  int unsigned cycle_limit;
  int unsigned cycle_count;
  tb_env env;
  tb_port_tests tests;

  tb_apb_if u_apb_if (.clk(clk));
  tb_axi_if u_dev_if[NUM_DEV_PORTS] (.clk(clk));
  tb_axi_if u_hbm_if[NUM_HBM_PORTS] (.clk(clk));
  tb_axi_if u_ddr_if[NUM_DDR_PORTS] (.clk(clk));
  tb_host_if u_host_if[NUM_HOST_PORTS] (.clk(clk));

  // Flat ports of the block
  logic [NUM_DEV_PORTS-1:0][AXI_ID_W-1:0] s_axi_awid;
  logic [NUM_DEV_PORTS-1:0][AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [NUM_DEV_PORTS-1:0][AXI_LEN_W-1:0] s_axi_awlen;
  logic [NUM_DEV_PORTS-1:0][2:0] s_axi_awsize;
  logic [NUM_DEV_PORTS-1:0][1:0] s_axi_awburst;
  logic [NUM_DEV_PORTS-1:0] s_axi_awlock;
  logic [NUM_DEV_PORTS-1:0][3:0] s_axi_awcache;
  logic [NUM_DEV_PORTS-1:0][2:0] s_axi_awprot;
  logic [NUM_DEV_PORTS-1:0][3:0] s_axi_awqos;
  logic [NUM_DEV_PORTS-1:0][AXI_USER_W-1:0] s_axi_awuser;
  logic [NUM_DEV_PORTS-1:0] s_axi_awvalid;
  logic [NUM_DEV_PORTS-1:0] s_axi_awready;
  logic [NUM_DEV_PORTS-1:0][DATA_W-1:0] s_axi_wdata;
  logic [NUM_DEV_PORTS-1:0][STRB_W-1:0] s_axi_wstrb;
  logic [NUM_DEV_PORTS-1:0] s_axi_wlast;
  logic [NUM_DEV_PORTS-1:0] s_axi_wvalid;
  logic [NUM_DEV_PORTS-1:0] s_axi_wready;
  logic [NUM_DEV_PORTS-1:0][AXI_ID_W-1:0] s_axi_bid;
  logic [NUM_DEV_PORTS-1:0][1:0] s_axi_bresp;
  logic [NUM_DEV_PORTS-1:0] s_axi_bvalid;
  logic [NUM_DEV_PORTS-1:0] s_axi_bready;
  logic [NUM_DEV_PORTS-1:0][AXI_ID_W-1:0] s_axi_arid;
  logic [NUM_DEV_PORTS-1:0][AXI_ADDR_W-1:0] s_axi_araddr;
  logic [NUM_DEV_PORTS-1:0][AXI_LEN_W-1:0] s_axi_arlen;
  logic [NUM_DEV_PORTS-1:0][2:0] s_axi_arsize;
  logic [NUM_DEV_PORTS-1:0][1:0] s_axi_arburst;
  logic [NUM_DEV_PORTS-1:0] s_axi_arlock;
  logic [NUM_DEV_PORTS-1:0][3:0] s_axi_arcache;
  logic [NUM_DEV_PORTS-1:0][2:0] s_axi_arprot;
  logic [NUM_DEV_PORTS-1:0][3:0] s_axi_arqos;
  logic [NUM_DEV_PORTS-1:0][AXI_USER_W-1:0] s_axi_aruser;
  logic [NUM_DEV_PORTS-1:0] s_axi_arvalid;
  logic [NUM_DEV_PORTS-1:0] s_axi_arready;
  logic [NUM_DEV_PORTS-1:0][AXI_ID_W-1:0] s_axi_rid;
  logic [NUM_DEV_PORTS-1:0][DATA_W-1:0] s_axi_rdata;
  logic [NUM_DEV_PORTS-1:0][1:0] s_axi_rresp;
  logic [NUM_DEV_PORTS-1:0] s_axi_rlast;
  logic [NUM_DEV_PORTS-1:0] s_axi_rvalid;
  logic [NUM_DEV_PORTS-1:0] s_axi_rready;
  logic [NUM_HOST_PORTS-1:0] hl_link_up;
  logic [NUM_HOST_PORTS-1:0] hl_host_ready;
  logic [NUM_HOST_PORTS-1:0] hl_rx_req_valid;
  logic [NUM_HOST_PORTS-1:0][2:0] hl_rx_req_opcode;
  logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_rx_req_line;
  logic [NUM_HOST_PORTS-1:0][TENANT_W-1:0] hl_rx_req_tenant;
  logic [NUM_HOST_PORTS-1:0] hl_rx_req_credit;
  logic [NUM_HOST_PORTS-1:0] hl_rx_rsp_valid;
  logic [NUM_HOST_PORTS-1:0][1:0] hl_rx_rsp_opcode;
  logic [NUM_HOST_PORTS-1:0] hl_rx_rsp_dirty;
  logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_rx_rsp_line;
  logic [NUM_HOST_PORTS-1:0] hl_rx_dat_valid;
  logic [NUM_HOST_PORTS-1:0] hl_rx_dat_kind;
  logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_rx_dat_line;
  logic [NUM_HOST_PORTS-1:0][STRB_W-1:0] hl_rx_dat_be;
  logic [NUM_HOST_PORTS-1:0][DATA_W-1:0] hl_rx_dat_data;
  logic [NUM_HOST_PORTS-1:0] hl_rx_dat_credit;
  logic [NUM_HOST_PORTS-1:0] hl_tx_rsp_valid;
  logic [NUM_HOST_PORTS-1:0][1:0] hl_tx_rsp_opcode;
  logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_rsp_line;
  logic [NUM_HOST_PORTS-1:0] hl_tx_rsp_credit;
  logic [NUM_HOST_PORTS-1:0] hl_tx_dat_valid;
  logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_dat_line;
  logic [NUM_HOST_PORTS-1:0][DATA_W-1:0] hl_tx_dat_data;
  logic [NUM_HOST_PORTS-1:0] hl_tx_dat_credit;
  logic [NUM_HOST_PORTS-1:0] hl_tx_snp_valid;
  logic [NUM_HOST_PORTS-1:0] hl_tx_snp_opcode;
  logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_snp_line;
  logic [NUM_HOST_PORTS-1:0] hl_tx_snp_credit;
  logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_awid;
  logic [NUM_HBM_PORTS-1:0][MEM_ADDR_W-1:0] hbm_axi_awaddr;
  logic [NUM_HBM_PORTS-1:0][AXI_LEN_W-1:0] hbm_axi_awlen;
  logic [NUM_HBM_PORTS-1:0][2:0] hbm_axi_awsize;
  logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_awburst;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_awvalid;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_awready;
  logic [NUM_HBM_PORTS-1:0][DATA_W-1:0] hbm_axi_wdata;
  logic [NUM_HBM_PORTS-1:0][STRB_W-1:0] hbm_axi_wstrb;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_wlast;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_wvalid;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_wready;
  logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_bid;
  logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_bresp;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_bvalid;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_bready;
  logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_arid;
  logic [NUM_HBM_PORTS-1:0][MEM_ADDR_W-1:0] hbm_axi_araddr;
  logic [NUM_HBM_PORTS-1:0][AXI_LEN_W-1:0] hbm_axi_arlen;
  logic [NUM_HBM_PORTS-1:0][2:0] hbm_axi_arsize;
  logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_arburst;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_arvalid;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_arready;
  logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_rid;
  logic [NUM_HBM_PORTS-1:0][DATA_W-1:0] hbm_axi_rdata;
  logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_rresp;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_rlast;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_rvalid;
  logic [NUM_HBM_PORTS-1:0] hbm_axi_rready;
  logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_awid;
  logic [NUM_DDR_PORTS-1:0][MEM_ADDR_W-1:0] ddr_axi_awaddr;
  logic [NUM_DDR_PORTS-1:0][AXI_LEN_W-1:0] ddr_axi_awlen;
  logic [NUM_DDR_PORTS-1:0][2:0] ddr_axi_awsize;
  logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_awburst;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_awvalid;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_awready;
  logic [NUM_DDR_PORTS-1:0][DATA_W-1:0] ddr_axi_wdata;
  logic [NUM_DDR_PORTS-1:0][STRB_W-1:0] ddr_axi_wstrb;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_wlast;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_wvalid;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_wready;
  logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_bid;
  logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_bresp;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_bvalid;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_bready;
  logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_arid;
  logic [NUM_DDR_PORTS-1:0][MEM_ADDR_W-1:0] ddr_axi_araddr;
  logic [NUM_DDR_PORTS-1:0][AXI_LEN_W-1:0] ddr_axi_arlen;
  logic [NUM_DDR_PORTS-1:0][2:0] ddr_axi_arsize;
  logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_arburst;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_arvalid;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_arready;
  logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_rid;
  logic [NUM_DDR_PORTS-1:0][DATA_W-1:0] ddr_axi_rdata;
  logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_rresp;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_rlast;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_rvalid;
  logic [NUM_DDR_PORTS-1:0] ddr_axi_rready;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // Block inputs change at the falling edge and block outputs reach the
  // interfaces one step later. The test classes run at the rising edge and
  // touch only the interfaces, so they never read or write a signal that the
  // block's own rising-edge logic is evaluating, which threaded simulation
  // would otherwise race. Every value still crosses at the same rising edge
  // as with direct wires.
  logic dut_rst_n = 1'b0;

  always @(negedge clk) begin
    dut_rst_n <= u_apb_if.rst_n;
  end

  // Device ports
  for (genvar p = 0; p < NUM_DEV_PORTS; p++) begin : gen_dev
    always @(negedge clk) begin
      s_axi_awid[p] <= u_dev_if[p].awid[AXI_ID_W-1:0];
      s_axi_awaddr[p] <= u_dev_if[p].awaddr;
      s_axi_awlen[p] <= u_dev_if[p].awlen;
      s_axi_awsize[p] <= u_dev_if[p].awsize;
      s_axi_awburst[p] <= u_dev_if[p].awburst;
      s_axi_awlock[p] <= u_dev_if[p].awlock;
      s_axi_awuser[p] <= u_dev_if[p].awuser;
      s_axi_awvalid[p] <= u_dev_if[p].awvalid;
      s_axi_wdata[p] <= u_dev_if[p].wdata;
      s_axi_wstrb[p] <= u_dev_if[p].wstrb;
      s_axi_wlast[p] <= u_dev_if[p].wlast;
      s_axi_wvalid[p] <= u_dev_if[p].wvalid;
      s_axi_bready[p] <= u_dev_if[p].bready;
      s_axi_arid[p] <= u_dev_if[p].arid[AXI_ID_W-1:0];
      s_axi_araddr[p] <= u_dev_if[p].araddr;
      s_axi_arlen[p] <= u_dev_if[p].arlen;
      s_axi_arsize[p] <= u_dev_if[p].arsize;
      s_axi_arburst[p] <= u_dev_if[p].arburst;
      s_axi_arlock[p] <= u_dev_if[p].arlock;
      s_axi_aruser[p] <= u_dev_if[p].aruser;
      s_axi_arvalid[p] <= u_dev_if[p].arvalid;
      s_axi_rready[p] <= u_dev_if[p].rready;
      s_axi_awcache[p] <= 4'(p);
      s_axi_arcache[p] <= 4'(p + 1);
      s_axi_awprot[p] <= 3'(p);
      s_axi_arprot[p] <= 3'(p + 2);
      s_axi_awqos[p] <= 4'(p + 3);
      s_axi_arqos[p] <= 4'(p + 4);
    end

    always @(negedge clk) begin
      #1;
      u_dev_if[p].awready <= s_axi_awready[p];
      u_dev_if[p].wready <= s_axi_wready[p];
      u_dev_if[p].bid <= MEM_ID_W'(s_axi_bid[p]);
      u_dev_if[p].bresp <= s_axi_bresp[p];
      u_dev_if[p].bvalid <= s_axi_bvalid[p];
      u_dev_if[p].arready <= s_axi_arready[p];
      u_dev_if[p].rid <= MEM_ID_W'(s_axi_rid[p]);
      u_dev_if[p].rdata <= s_axi_rdata[p];
      u_dev_if[p].rresp <= s_axi_rresp[p];
      u_dev_if[p].rlast <= s_axi_rlast[p];
      u_dev_if[p].rvalid <= s_axi_rvalid[p];
    end
  end

  // HBM ports
  for (genvar p = 0; p < NUM_HBM_PORTS; p++) begin : gen_hbm
    assign u_hbm_if[p].awlock = 1'b0;
    assign u_hbm_if[p].arlock = 1'b0;
    assign u_hbm_if[p].awuser = '0;
    assign u_hbm_if[p].aruser = '0;
    always @(negedge clk) begin
      hbm_axi_awready[p] <= u_hbm_if[p].awready;
      hbm_axi_wready[p] <= u_hbm_if[p].wready;
      hbm_axi_bid[p] <= u_hbm_if[p].bid;
      hbm_axi_bresp[p] <= u_hbm_if[p].bresp;
      hbm_axi_bvalid[p] <= u_hbm_if[p].bvalid;
      hbm_axi_arready[p] <= u_hbm_if[p].arready;
      hbm_axi_rid[p] <= u_hbm_if[p].rid;
      hbm_axi_rdata[p] <= u_hbm_if[p].rdata;
      hbm_axi_rresp[p] <= u_hbm_if[p].rresp;
      hbm_axi_rlast[p] <= u_hbm_if[p].rlast;
      hbm_axi_rvalid[p] <= u_hbm_if[p].rvalid;
    end

    always @(negedge clk) begin
      #1;
      u_hbm_if[p].awid <= hbm_axi_awid[p];
      u_hbm_if[p].awaddr <= AXI_ADDR_W'(hbm_axi_awaddr[p]);
      u_hbm_if[p].awlen <= hbm_axi_awlen[p];
      u_hbm_if[p].awsize <= hbm_axi_awsize[p];
      u_hbm_if[p].awburst <= hbm_axi_awburst[p];
      u_hbm_if[p].awvalid <= hbm_axi_awvalid[p];
      u_hbm_if[p].wdata <= hbm_axi_wdata[p];
      u_hbm_if[p].wstrb <= hbm_axi_wstrb[p];
      u_hbm_if[p].wlast <= hbm_axi_wlast[p];
      u_hbm_if[p].wvalid <= hbm_axi_wvalid[p];
      u_hbm_if[p].bready <= hbm_axi_bready[p];
      u_hbm_if[p].arid <= hbm_axi_arid[p];
      u_hbm_if[p].araddr <= AXI_ADDR_W'(hbm_axi_araddr[p]);
      u_hbm_if[p].arlen <= hbm_axi_arlen[p];
      u_hbm_if[p].arsize <= hbm_axi_arsize[p];
      u_hbm_if[p].arburst <= hbm_axi_arburst[p];
      u_hbm_if[p].arvalid <= hbm_axi_arvalid[p];
      u_hbm_if[p].rready <= hbm_axi_rready[p];
    end
  end

  // DDR ports
  for (genvar p = 0; p < NUM_DDR_PORTS; p++) begin : gen_ddr
    assign u_ddr_if[p].awlock = 1'b0;
    assign u_ddr_if[p].arlock = 1'b0;
    assign u_ddr_if[p].awuser = '0;
    assign u_ddr_if[p].aruser = '0;
    always @(negedge clk) begin
      ddr_axi_awready[p] <= u_ddr_if[p].awready;
      ddr_axi_wready[p] <= u_ddr_if[p].wready;
      ddr_axi_bid[p] <= u_ddr_if[p].bid;
      ddr_axi_bresp[p] <= u_ddr_if[p].bresp;
      ddr_axi_bvalid[p] <= u_ddr_if[p].bvalid;
      ddr_axi_arready[p] <= u_ddr_if[p].arready;
      ddr_axi_rid[p] <= u_ddr_if[p].rid;
      ddr_axi_rdata[p] <= u_ddr_if[p].rdata;
      ddr_axi_rresp[p] <= u_ddr_if[p].rresp;
      ddr_axi_rlast[p] <= u_ddr_if[p].rlast;
      ddr_axi_rvalid[p] <= u_ddr_if[p].rvalid;
    end

    always @(negedge clk) begin
      #1;
      u_ddr_if[p].awid <= ddr_axi_awid[p];
      u_ddr_if[p].awaddr <= AXI_ADDR_W'(ddr_axi_awaddr[p]);
      u_ddr_if[p].awlen <= ddr_axi_awlen[p];
      u_ddr_if[p].awsize <= ddr_axi_awsize[p];
      u_ddr_if[p].awburst <= ddr_axi_awburst[p];
      u_ddr_if[p].awvalid <= ddr_axi_awvalid[p];
      u_ddr_if[p].wdata <= ddr_axi_wdata[p];
      u_ddr_if[p].wstrb <= ddr_axi_wstrb[p];
      u_ddr_if[p].wlast <= ddr_axi_wlast[p];
      u_ddr_if[p].wvalid <= ddr_axi_wvalid[p];
      u_ddr_if[p].bready <= ddr_axi_bready[p];
      u_ddr_if[p].arid <= ddr_axi_arid[p];
      u_ddr_if[p].araddr <= AXI_ADDR_W'(ddr_axi_araddr[p]);
      u_ddr_if[p].arlen <= ddr_axi_arlen[p];
      u_ddr_if[p].arsize <= ddr_axi_arsize[p];
      u_ddr_if[p].arburst <= ddr_axi_arburst[p];
      u_ddr_if[p].arvalid <= ddr_axi_arvalid[p];
      u_ddr_if[p].rready <= ddr_axi_rready[p];
    end
  end

  // Host link ports
  for (genvar p = 0; p < NUM_HOST_PORTS; p++) begin : gen_host
    always @(negedge clk) begin
      hl_host_ready[p] <= u_host_if[p].host_ready;
      hl_rx_req_valid[p] <= u_host_if[p].rx_req_valid;
      hl_rx_req_opcode[p] <= u_host_if[p].rx_req_opcode;
      hl_rx_req_line[p] <= u_host_if[p].rx_req_line;
      hl_rx_req_tenant[p] <= u_host_if[p].rx_req_tenant;
      hl_rx_rsp_valid[p] <= u_host_if[p].rx_rsp_valid;
      hl_rx_rsp_opcode[p] <= u_host_if[p].rx_rsp_opcode;
      hl_rx_rsp_dirty[p] <= u_host_if[p].rx_rsp_dirty;
      hl_rx_rsp_line[p] <= u_host_if[p].rx_rsp_line;
      hl_rx_dat_valid[p] <= u_host_if[p].rx_dat_valid;
      hl_rx_dat_kind[p] <= u_host_if[p].rx_dat_kind;
      hl_rx_dat_line[p] <= u_host_if[p].rx_dat_line;
      hl_rx_dat_be[p] <= u_host_if[p].rx_dat_be;
      hl_rx_dat_data[p] <= u_host_if[p].rx_dat_data;
      hl_tx_rsp_credit[p] <= u_host_if[p].tx_rsp_credit;
      hl_tx_dat_credit[p] <= u_host_if[p].tx_dat_credit;
      hl_tx_snp_credit[p] <= u_host_if[p].tx_snp_credit;
    end

    always @(negedge clk) begin
      #1;
      u_host_if[p].link_up <= hl_link_up[p];
      u_host_if[p].rx_req_credit <= hl_rx_req_credit[p];
      u_host_if[p].rx_dat_credit <= hl_rx_dat_credit[p];
      u_host_if[p].tx_rsp_valid <= hl_tx_rsp_valid[p];
      u_host_if[p].tx_rsp_opcode <= hl_tx_rsp_opcode[p];
      u_host_if[p].tx_rsp_line <= hl_tx_rsp_line[p];
      u_host_if[p].tx_dat_valid <= hl_tx_dat_valid[p];
      u_host_if[p].tx_dat_line <= hl_tx_dat_line[p];
      u_host_if[p].tx_dat_data <= hl_tx_dat_data[p];
      u_host_if[p].tx_snp_valid <= hl_tx_snp_valid[p];
      u_host_if[p].tx_snp_opcode <= hl_tx_snp_opcode[p];
      u_host_if[p].tx_snp_line <= hl_tx_snp_line[p];
    end
  end

  // APB
  always @(negedge clk) begin
    apb_psel <= u_apb_if.psel;
    apb_penable <= u_apb_if.penable;
    apb_pwrite <= u_apb_if.pwrite;
    apb_paddr <= u_apb_if.paddr;
    apb_pwdata <= u_apb_if.pwdata;
  end

  always @(negedge clk) begin
    #1;
    u_apb_if.prdata <= apb_prdata;
    u_apb_if.pready <= apb_pready;
    u_apb_if.pslverr <= apb_pslverr;
    u_apb_if.irq <= irq;
  end

  akm_top u_dut (
      .clk(clk),
      .rst_n(dut_rst_n),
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
      .hl_link_up(hl_link_up),
      .hl_host_ready(hl_host_ready),
      .hl_rx_req_valid(hl_rx_req_valid),
      .hl_rx_req_opcode(hl_rx_req_opcode),
      .hl_rx_req_line(hl_rx_req_line),
      .hl_rx_req_tenant(hl_rx_req_tenant),
      .hl_rx_req_credit(hl_rx_req_credit),
      .hl_rx_rsp_valid(hl_rx_rsp_valid),
      .hl_rx_rsp_opcode(hl_rx_rsp_opcode),
      .hl_rx_rsp_dirty(hl_rx_rsp_dirty),
      .hl_rx_rsp_line(hl_rx_rsp_line),
      .hl_rx_dat_valid(hl_rx_dat_valid),
      .hl_rx_dat_kind(hl_rx_dat_kind),
      .hl_rx_dat_line(hl_rx_dat_line),
      .hl_rx_dat_be(hl_rx_dat_be),
      .hl_rx_dat_data(hl_rx_dat_data),
      .hl_rx_dat_credit(hl_rx_dat_credit),
      .hl_tx_rsp_valid(hl_tx_rsp_valid),
      .hl_tx_rsp_opcode(hl_tx_rsp_opcode),
      .hl_tx_rsp_line(hl_tx_rsp_line),
      .hl_tx_rsp_credit(hl_tx_rsp_credit),
      .hl_tx_dat_valid(hl_tx_dat_valid),
      .hl_tx_dat_line(hl_tx_dat_line),
      .hl_tx_dat_data(hl_tx_dat_data),
      .hl_tx_dat_credit(hl_tx_dat_credit),
      .hl_tx_snp_valid(hl_tx_snp_valid),
      .hl_tx_snp_opcode(hl_tx_snp_opcode),
      .hl_tx_snp_line(hl_tx_snp_line),
      .hl_tx_snp_credit(hl_tx_snp_credit),
      .hbm_axi_awid(hbm_axi_awid),
      .hbm_axi_awaddr(hbm_axi_awaddr),
      .hbm_axi_awlen(hbm_axi_awlen),
      .hbm_axi_awsize(hbm_axi_awsize),
      .hbm_axi_awburst(hbm_axi_awburst),
      .hbm_axi_awvalid(hbm_axi_awvalid),
      .hbm_axi_awready(hbm_axi_awready),
      .hbm_axi_wdata(hbm_axi_wdata),
      .hbm_axi_wstrb(hbm_axi_wstrb),
      .hbm_axi_wlast(hbm_axi_wlast),
      .hbm_axi_wvalid(hbm_axi_wvalid),
      .hbm_axi_wready(hbm_axi_wready),
      .hbm_axi_bid(hbm_axi_bid),
      .hbm_axi_bresp(hbm_axi_bresp),
      .hbm_axi_bvalid(hbm_axi_bvalid),
      .hbm_axi_bready(hbm_axi_bready),
      .hbm_axi_arid(hbm_axi_arid),
      .hbm_axi_araddr(hbm_axi_araddr),
      .hbm_axi_arlen(hbm_axi_arlen),
      .hbm_axi_arsize(hbm_axi_arsize),
      .hbm_axi_arburst(hbm_axi_arburst),
      .hbm_axi_arvalid(hbm_axi_arvalid),
      .hbm_axi_arready(hbm_axi_arready),
      .hbm_axi_rid(hbm_axi_rid),
      .hbm_axi_rdata(hbm_axi_rdata),
      .hbm_axi_rresp(hbm_axi_rresp),
      .hbm_axi_rlast(hbm_axi_rlast),
      .hbm_axi_rvalid(hbm_axi_rvalid),
      .hbm_axi_rready(hbm_axi_rready),
      .ddr_axi_awid(ddr_axi_awid),
      .ddr_axi_awaddr(ddr_axi_awaddr),
      .ddr_axi_awlen(ddr_axi_awlen),
      .ddr_axi_awsize(ddr_axi_awsize),
      .ddr_axi_awburst(ddr_axi_awburst),
      .ddr_axi_awvalid(ddr_axi_awvalid),
      .ddr_axi_awready(ddr_axi_awready),
      .ddr_axi_wdata(ddr_axi_wdata),
      .ddr_axi_wstrb(ddr_axi_wstrb),
      .ddr_axi_wlast(ddr_axi_wlast),
      .ddr_axi_wvalid(ddr_axi_wvalid),
      .ddr_axi_wready(ddr_axi_wready),
      .ddr_axi_bid(ddr_axi_bid),
      .ddr_axi_bresp(ddr_axi_bresp),
      .ddr_axi_bvalid(ddr_axi_bvalid),
      .ddr_axi_bready(ddr_axi_bready),
      .ddr_axi_arid(ddr_axi_arid),
      .ddr_axi_araddr(ddr_axi_araddr),
      .ddr_axi_arlen(ddr_axi_arlen),
      .ddr_axi_arsize(ddr_axi_arsize),
      .ddr_axi_arburst(ddr_axi_arburst),
      .ddr_axi_arvalid(ddr_axi_arvalid),
      .ddr_axi_arready(ddr_axi_arready),
      .ddr_axi_rid(ddr_axi_rid),
      .ddr_axi_rdata(ddr_axi_rdata),
      .ddr_axi_rresp(ddr_axi_rresp),
      .ddr_axi_rlast(ddr_axi_rlast),
      .ddr_axi_rvalid(ddr_axi_rvalid),
      .ddr_axi_rready(ddr_axi_rready),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  // Protocol checkers
  for (genvar p = 0; p < NUM_DEV_PORTS; p++) begin : gen_dev_chk
    tb_axi_chk #(
        .BLOCK_IS_SLAVE(1'b1),
        .NAME("device port")
    ) u_chk (
        .rst_n(u_apb_if.rst_n),
        .block_rst_n(dut_rst_n),
        .bus(u_dev_if[p])
    );
  end
  for (genvar p = 0; p < NUM_HBM_PORTS; p++) begin : gen_hbm_chk
    tb_axi_chk #(
        .BLOCK_IS_SLAVE(1'b0),
        .NAME("hbm port")
    ) u_chk (
        .rst_n(u_apb_if.rst_n),
        .block_rst_n(dut_rst_n),
        .bus(u_hbm_if[p])
    );
  end
  for (genvar p = 0; p < NUM_DDR_PORTS; p++) begin : gen_ddr_chk
    tb_axi_chk #(
        .BLOCK_IS_SLAVE(1'b0),
        .NAME("ddr port")
    ) u_chk (
        .rst_n(u_apb_if.rst_n),
        .block_rst_n(dut_rst_n),
        .bus(u_ddr_if[p])
    );
  end
  for (genvar p = 0; p < NUM_HOST_PORTS; p++) begin : gen_host_chk
    tb_host_chk #(
        .NAME("host port")
    ) u_chk (
        .rst_n(u_apb_if.rst_n),
        .block_rst_n(dut_rst_n),
        .link(u_host_if[p])
    );
  end

  // Clock and cycle watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > cycle_limit) begin
      $display("ERROR watchdog: test not finished after %0d cycles", cycle_limit);
      tb_log::report_errors();
      $display("%0d checks, %0d errors before the watchdog", tb_log::checks, tb_log::errors);
      $fatal(1);
    end
    if (env != null) env.tick();
  end

  initial begin
    virtual tb_axi_if dev_vif[NUM_DEV_PORTS];
    virtual tb_axi_if hbm_vif[NUM_HBM_PORTS];
    virtual tb_axi_if ddr_vif[NUM_DDR_PORTS];
    cycle_count = 0;
    u_apb_if.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("CYCLE_LIMIT=%d", cycle_limit)) cycle_limit = 150000;
    dev_vif[0] = u_dev_if[0];
    dev_vif[1] = u_dev_if[1];
    dev_vif[2] = u_dev_if[2];
    dev_vif[3] = u_dev_if[3];
    hbm_vif[0] = u_hbm_if[0];
    hbm_vif[1] = u_hbm_if[1];
    hbm_vif[2] = u_hbm_if[2];
    hbm_vif[3] = u_hbm_if[3];
    ddr_vif[0] = u_ddr_if[0];
    ddr_vif[1] = u_ddr_if[1];
    env = new(dev_vif, hbm_vif, ddr_vif, u_host_if[0], u_host_if[1], u_apb_if);
    tests = new(env);
    tests.run(test_name);
    env.cycles(5);
    tb_log::report();
    tb_log::report_errors();
    $display("%0d checks, %0d errors", tb_log::checks, tb_log::errors);
    if (tb_log::errors == 0 && tb_log::checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
