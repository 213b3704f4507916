// Akimiski-TMC top level: device ports, host link, four banks, the memory side
// and the tiering units.

module akm_top
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Device AXI4 slave ports
    input logic [NUM_DEV_PORTS-1:0][AXI_ID_W-1:0] s_axi_awid,
    input logic [NUM_DEV_PORTS-1:0][AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic [NUM_DEV_PORTS-1:0][AXI_LEN_W-1:0] s_axi_awlen,
    input logic [NUM_DEV_PORTS-1:0][2:0] s_axi_awsize,
    input logic [NUM_DEV_PORTS-1:0][1:0] s_axi_awburst,
    input logic [NUM_DEV_PORTS-1:0] s_axi_awlock,
    input logic [NUM_DEV_PORTS-1:0][3:0] s_axi_awcache,
    input logic [NUM_DEV_PORTS-1:0][2:0] s_axi_awprot,
    input logic [NUM_DEV_PORTS-1:0][3:0] s_axi_awqos,
    input logic [NUM_DEV_PORTS-1:0][AXI_USER_W-1:0] s_axi_awuser,
    input logic [NUM_DEV_PORTS-1:0] s_axi_awvalid,
    output logic [NUM_DEV_PORTS-1:0] s_axi_awready,
    input logic [NUM_DEV_PORTS-1:0][DATA_W-1:0] s_axi_wdata,
    input logic [NUM_DEV_PORTS-1:0][STRB_W-1:0] s_axi_wstrb,
    input logic [NUM_DEV_PORTS-1:0] s_axi_wlast,
    input logic [NUM_DEV_PORTS-1:0] s_axi_wvalid,
    output logic [NUM_DEV_PORTS-1:0] s_axi_wready,
    output logic [NUM_DEV_PORTS-1:0][AXI_ID_W-1:0] s_axi_bid,
    output logic [NUM_DEV_PORTS-1:0][1:0] s_axi_bresp,
    output logic [NUM_DEV_PORTS-1:0] s_axi_bvalid,
    input logic [NUM_DEV_PORTS-1:0] s_axi_bready,
    input logic [NUM_DEV_PORTS-1:0][AXI_ID_W-1:0] s_axi_arid,
    input logic [NUM_DEV_PORTS-1:0][AXI_ADDR_W-1:0] s_axi_araddr,
    input logic [NUM_DEV_PORTS-1:0][AXI_LEN_W-1:0] s_axi_arlen,
    input logic [NUM_DEV_PORTS-1:0][2:0] s_axi_arsize,
    input logic [NUM_DEV_PORTS-1:0][1:0] s_axi_arburst,
    input logic [NUM_DEV_PORTS-1:0] s_axi_arlock,
    input logic [NUM_DEV_PORTS-1:0][3:0] s_axi_arcache,
    input logic [NUM_DEV_PORTS-1:0][2:0] s_axi_arprot,
    input logic [NUM_DEV_PORTS-1:0][3:0] s_axi_arqos,
    input logic [NUM_DEV_PORTS-1:0][AXI_USER_W-1:0] s_axi_aruser,
    input logic [NUM_DEV_PORTS-1:0] s_axi_arvalid,
    output logic [NUM_DEV_PORTS-1:0] s_axi_arready,
    output logic [NUM_DEV_PORTS-1:0][AXI_ID_W-1:0] s_axi_rid,
    output logic [NUM_DEV_PORTS-1:0][DATA_W-1:0] s_axi_rdata,
    output logic [NUM_DEV_PORTS-1:0][1:0] s_axi_rresp,
    output logic [NUM_DEV_PORTS-1:0] s_axi_rlast,
    output logic [NUM_DEV_PORTS-1:0] s_axi_rvalid,
    input logic [NUM_DEV_PORTS-1:0] s_axi_rready,

    // Host link, block receives
    output logic [NUM_HOST_PORTS-1:0] hl_link_up,
    input logic [NUM_HOST_PORTS-1:0] hl_host_ready,
    input logic [NUM_HOST_PORTS-1:0] hl_rx_req_valid,
    input logic [NUM_HOST_PORTS-1:0][2:0] hl_rx_req_opcode,
    input logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_rx_req_line,
    input logic [NUM_HOST_PORTS-1:0][TENANT_W-1:0] hl_rx_req_tenant,
    output logic [NUM_HOST_PORTS-1:0] hl_rx_req_credit,
    input logic [NUM_HOST_PORTS-1:0] hl_rx_rsp_valid,
    input logic [NUM_HOST_PORTS-1:0][1:0] hl_rx_rsp_opcode,
    input logic [NUM_HOST_PORTS-1:0] hl_rx_rsp_dirty,
    input logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_rx_rsp_line,
    input logic [NUM_HOST_PORTS-1:0] hl_rx_dat_valid,
    input logic [NUM_HOST_PORTS-1:0] hl_rx_dat_kind,
    input logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_rx_dat_line,
    input logic [NUM_HOST_PORTS-1:0][STRB_W-1:0] hl_rx_dat_be,
    input logic [NUM_HOST_PORTS-1:0][DATA_W-1:0] hl_rx_dat_data,
    output logic [NUM_HOST_PORTS-1:0] hl_rx_dat_credit,

    // Host link, block sends
    output logic [NUM_HOST_PORTS-1:0] hl_tx_rsp_valid,
    output logic [NUM_HOST_PORTS-1:0][1:0] hl_tx_rsp_opcode,
    output logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_rsp_line,
    input logic [NUM_HOST_PORTS-1:0] hl_tx_rsp_credit,
    output logic [NUM_HOST_PORTS-1:0] hl_tx_dat_valid,
    output logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_dat_line,
    output logic [NUM_HOST_PORTS-1:0][DATA_W-1:0] hl_tx_dat_data,
    input logic [NUM_HOST_PORTS-1:0] hl_tx_dat_credit,
    output logic [NUM_HOST_PORTS-1:0] hl_tx_snp_valid,
    output logic [NUM_HOST_PORTS-1:0] hl_tx_snp_opcode,
    output logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_snp_line,
    input logic [NUM_HOST_PORTS-1:0] hl_tx_snp_credit,

    // HBM AXI4 master ports
    output logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_awid,
    output logic [NUM_HBM_PORTS-1:0][MEM_ADDR_W-1:0] hbm_axi_awaddr,
    output logic [NUM_HBM_PORTS-1:0][AXI_LEN_W-1:0] hbm_axi_awlen,
    output logic [NUM_HBM_PORTS-1:0][2:0] hbm_axi_awsize,
    output logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_awburst,
    output logic [NUM_HBM_PORTS-1:0] hbm_axi_awvalid,
    input logic [NUM_HBM_PORTS-1:0] hbm_axi_awready,
    output logic [NUM_HBM_PORTS-1:0][DATA_W-1:0] hbm_axi_wdata,
    output logic [NUM_HBM_PORTS-1:0][STRB_W-1:0] hbm_axi_wstrb,
    output logic [NUM_HBM_PORTS-1:0] hbm_axi_wlast,
    output logic [NUM_HBM_PORTS-1:0] hbm_axi_wvalid,
    input logic [NUM_HBM_PORTS-1:0] hbm_axi_wready,
    input logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_bid,
    input logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_bresp,
    input logic [NUM_HBM_PORTS-1:0] hbm_axi_bvalid,
    output logic [NUM_HBM_PORTS-1:0] hbm_axi_bready,
    output logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_arid,
    output logic [NUM_HBM_PORTS-1:0][MEM_ADDR_W-1:0] hbm_axi_araddr,
    output logic [NUM_HBM_PORTS-1:0][AXI_LEN_W-1:0] hbm_axi_arlen,
    output logic [NUM_HBM_PORTS-1:0][2:0] hbm_axi_arsize,
    output logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_arburst,
    output logic [NUM_HBM_PORTS-1:0] hbm_axi_arvalid,
    input logic [NUM_HBM_PORTS-1:0] hbm_axi_arready,
    input logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_rid,
    input logic [NUM_HBM_PORTS-1:0][DATA_W-1:0] hbm_axi_rdata,
    input logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_rresp,
    input logic [NUM_HBM_PORTS-1:0] hbm_axi_rlast,
    input logic [NUM_HBM_PORTS-1:0] hbm_axi_rvalid,
    output logic [NUM_HBM_PORTS-1:0] hbm_axi_rready,

    // DDR5 AXI4 master ports
    output logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_awid,
    output logic [NUM_DDR_PORTS-1:0][MEM_ADDR_W-1:0] ddr_axi_awaddr,
    output logic [NUM_DDR_PORTS-1:0][AXI_LEN_W-1:0] ddr_axi_awlen,
    output logic [NUM_DDR_PORTS-1:0][2:0] ddr_axi_awsize,
    output logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_awburst,
    output logic [NUM_DDR_PORTS-1:0] ddr_axi_awvalid,
    input logic [NUM_DDR_PORTS-1:0] ddr_axi_awready,
    output logic [NUM_DDR_PORTS-1:0][DATA_W-1:0] ddr_axi_wdata,
    output logic [NUM_DDR_PORTS-1:0][STRB_W-1:0] ddr_axi_wstrb,
    output logic [NUM_DDR_PORTS-1:0] ddr_axi_wlast,
    output logic [NUM_DDR_PORTS-1:0] ddr_axi_wvalid,
    input logic [NUM_DDR_PORTS-1:0] ddr_axi_wready,
    input logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_bid,
    input logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_bresp,
    input logic [NUM_DDR_PORTS-1:0] ddr_axi_bvalid,
    output logic [NUM_DDR_PORTS-1:0] ddr_axi_bready,
    output logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_arid,
    output logic [NUM_DDR_PORTS-1:0][MEM_ADDR_W-1:0] ddr_axi_araddr,
    output logic [NUM_DDR_PORTS-1:0][AXI_LEN_W-1:0] ddr_axi_arlen,
    output logic [NUM_DDR_PORTS-1:0][2:0] ddr_axi_arsize,
    output logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_arburst,
    output logic [NUM_DDR_PORTS-1:0] ddr_axi_arvalid,
    input logic [NUM_DDR_PORTS-1:0] ddr_axi_arready,
    input logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_rid,
    input logic [NUM_DDR_PORTS-1:0][DATA_W-1:0] ddr_axi_rdata,
    input logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_rresp,
    input logic [NUM_DDR_PORTS-1:0] ddr_axi_rlast,
    input logic [NUM_DDR_PORTS-1:0] ddr_axi_rvalid,
    output logic [NUM_DDR_PORTS-1:0] ddr_axi_rready,

    // APB register slave
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    output logic irq
);

  // Unit buses
  akm_cfg_if cfg_bus ();
  akm_line_req_if dev_req[NUM_DEV_PORTS] ();
  akm_line_req_if regulated_req[NUM_DEV_PORTS] ();
  akm_line_req_if host_req[NUM_BANKS] ();
  akm_line_req_if probe_req[NUM_BANKS] ();
  akm_line_req_if bank_req[NUM_BANKS] ();
  akm_bank_hold_if bank_hold[NUM_BANKS] ();
  akm_dev_rsp_if dev_rsp[NUM_BANKS] ();
  akm_host_bank_if host_bank[NUM_BANKS] ();
  akm_lane_if lane_bus[NUM_BANKS] ();
  akm_remap_if remap_bus[NUM_BANKS] ();
  akm_mig_lookup_if mig_lookup[NUM_BANKS] ();
  akm_hot_report_if hot_report[NUM_BANKS] ();
  akm_accessed_if accessed[NUM_BANKS] ();
  akm_mem_if mem_src[NUM_MEM_SOURCES] ();
  akm_shootdown_if shootdown ();
  akm_bank_stat_if bank_stat[NUM_BANKS] ();
  akm_fault_if faults[NUM_FAULT_SOURCES] ();
  akm_wbb_query_if wbb_query[NUM_BANKS] ();
  akm_candidate_if candidates ();
  akm_frame_if frame_bus ();
  akm_remap_order_if remap_order ();
  akm_tier_stat_if tier_stat ();
  akm_flip_if flip_bus[NUM_BANKS] ();
  akm_flip_ctrl_if flip_ctrl ();

  // Device ingress
  for (genvar port = 0; port < NUM_DEV_PORTS; port++) begin : g_ingress
    akm_ingress #(
        .PORT(port)
    ) u_ingress (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg_bus),
        .s_axi_awid(s_axi_awid[port]),
        .s_axi_awaddr(s_axi_awaddr[port]),
        .s_axi_awlen(s_axi_awlen[port]),
        .s_axi_awsize(s_axi_awsize[port]),
        .s_axi_awburst(s_axi_awburst[port]),
        .s_axi_awlock(s_axi_awlock[port]),
        .s_axi_awcache(s_axi_awcache[port]),
        .s_axi_awprot(s_axi_awprot[port]),
        .s_axi_awqos(s_axi_awqos[port]),
        .s_axi_awuser(s_axi_awuser[port]),
        .s_axi_awvalid(s_axi_awvalid[port]),
        .s_axi_awready(s_axi_awready[port]),
        .s_axi_wdata(s_axi_wdata[port]),
        .s_axi_wstrb(s_axi_wstrb[port]),
        .s_axi_wlast(s_axi_wlast[port]),
        .s_axi_wvalid(s_axi_wvalid[port]),
        .s_axi_wready(s_axi_wready[port]),
        .s_axi_bid(s_axi_bid[port]),
        .s_axi_bresp(s_axi_bresp[port]),
        .s_axi_bvalid(s_axi_bvalid[port]),
        .s_axi_bready(s_axi_bready[port]),
        .s_axi_arid(s_axi_arid[port]),
        .s_axi_araddr(s_axi_araddr[port]),
        .s_axi_arlen(s_axi_arlen[port]),
        .s_axi_arsize(s_axi_arsize[port]),
        .s_axi_arburst(s_axi_arburst[port]),
        .s_axi_arlock(s_axi_arlock[port]),
        .s_axi_arcache(s_axi_arcache[port]),
        .s_axi_arprot(s_axi_arprot[port]),
        .s_axi_arqos(s_axi_arqos[port]),
        .s_axi_aruser(s_axi_aruser[port]),
        .s_axi_arvalid(s_axi_arvalid[port]),
        .s_axi_arready(s_axi_arready[port]),
        .s_axi_rid(s_axi_rid[port]),
        .s_axi_rdata(s_axi_rdata[port]),
        .s_axi_rresp(s_axi_rresp[port]),
        .s_axi_rlast(s_axi_rlast[port]),
        .s_axi_rvalid(s_axi_rvalid[port]),
        .s_axi_rready(s_axi_rready[port]),
        .req(dev_req[port]),
        .rsp(dev_rsp),
        .fault(faults[FSRC_INGRESS0+port])
    );
  end

  akm_ingress_regulator u_regulator (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_bus),
      .port_in(dev_req),
      .port_out(regulated_req)
  );

  akm_req_xbar u_xbar (
      .clk(clk),
      .rst_n(rst_n),
      .port_req(regulated_req),
      .host_req(host_req),
      .probe_req(probe_req),
      .bank_req(bank_req),
      .bank_hold(bank_hold)
  );

  // Banks and their lanes
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    akm_bank #(
        .BANK_ID(bank)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg_bus),
        .req(bank_req[bank]),
        .hold(bank_hold[bank]),
        .dev_rsp(dev_rsp[bank]),
        .host(host_bank[bank]),
        .lane(lane_bus[bank]),
        .wbb(wbb_query[bank]),
        .stat(bank_stat[bank]),
        .flip(flip_bus[bank]),
        .fault(faults[FSRC_BANK0+bank])
    );

    akm_lane #(
        .BANK_ID(bank)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg_bus),
        .bank(lane_bus[bank]),
        .remap(remap_bus[bank]),
        .mig(mig_lookup[bank]),
        .hot(hot_report[bank]),
        .accessed(accessed[bank]),
        .mem(mem_src[bank]),
        .fault(faults[FSRC_LANE0+bank])
    );
  end

  // Host link
  akm_host_agent u_host_agent (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_bus),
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
      .bank_req(host_req),
      .bank(host_bank),
      .fault(faults[FSRC_HOST])
  );

  // Remap cache and walker
  akm_remap u_remap (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .lane (remap_bus),
      .mig  (shootdown),
      .order(remap_order),
      .mem  (mem_src[MSRC_WALKER]),
      .fault(faults[FSRC_REMAP])
  );

  // Tiering: hotness tracker, migration engine and frame allocator
  akm_hot u_hot (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_bus),
      .report(hot_report),
      .cand(candidates),
      .stat(tier_stat)
  );

  akm_mig u_mig (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_bus),
      .lookup(mig_lookup),
      .shootdown(shootdown),
      .wbb(wbb_query),
      .cand(candidates),
      .frame(frame_bus),
      .mem(mem_src[MSRC_MIGRATION]),
      .flip(flip_bus),
      .flip_ctrl(flip_ctrl),
      .stat(tier_stat),
      .fault(faults[FSRC_MIG])
  );

  akm_frame u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_bus),
      .accessed(accessed),
      .mig(frame_bus),
      .remap_order(remap_order),
      .mem(mem_src[MSRC_FRAME_ALLOC]),
      .stat(tier_stat),
      .fault(faults[FSRC_FRAME])
  );

  akm_mem_ports u_mem_ports (
      .clk(clk),
      .rst_n(rst_n),
      .src(mem_src),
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
      .ddr_axi_rready(ddr_axi_rready)
  );

  // Control
  akm_ctrl u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .hl_link_up(hl_link_up),
      .hl_host_ready(hl_host_ready),
      .cfg(cfg_bus),
      .stat(bank_stat),
      .tier(tier_stat),
      .probe(probe_req),
      .flip(flip_ctrl),
      .fault(faults)
  );

endmodule
