// Layout top of the host link agent with flat ports

module akm_host_agent_pnr
  import akm_pkg::*;
  import akm_pnr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input akm_cfg_t cfg,

    input  logic [NUM_HOST_PORTS-1:0]                  hl_rx_req_valid,
    input  logic [NUM_HOST_PORTS-1:0][            2:0] hl_rx_req_opcode,
    input  logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_rx_req_line,
    input  logic [NUM_HOST_PORTS-1:0][   TENANT_W-1:0] hl_rx_req_tenant,
    output logic [NUM_HOST_PORTS-1:0]                  hl_rx_req_credit,
    input  logic [NUM_HOST_PORTS-1:0]                  hl_rx_rsp_valid,
    input  logic [NUM_HOST_PORTS-1:0][            1:0] hl_rx_rsp_opcode,
    input  logic [NUM_HOST_PORTS-1:0]                  hl_rx_rsp_dirty,
    input  logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_rx_rsp_line,
    input  logic [NUM_HOST_PORTS-1:0]                  hl_rx_dat_valid,
    input  logic [NUM_HOST_PORTS-1:0]                  hl_rx_dat_kind,
    input  logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_rx_dat_line,
    input  logic [NUM_HOST_PORTS-1:0][     STRB_W-1:0] hl_rx_dat_be,
    input  logic [NUM_HOST_PORTS-1:0][     DATA_W-1:0] hl_rx_dat_data,
    output logic [NUM_HOST_PORTS-1:0]                  hl_rx_dat_credit,
    output logic [NUM_HOST_PORTS-1:0]                  hl_tx_rsp_valid,
    output logic [NUM_HOST_PORTS-1:0][            1:0] hl_tx_rsp_opcode,
    output logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_rsp_line,
    input  logic [NUM_HOST_PORTS-1:0]                  hl_tx_rsp_credit,
    output logic [NUM_HOST_PORTS-1:0]                  hl_tx_dat_valid,
    output logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_dat_line,
    output logic [NUM_HOST_PORTS-1:0][     DATA_W-1:0] hl_tx_dat_data,
    input  logic [NUM_HOST_PORTS-1:0]                  hl_tx_dat_credit,
    output logic [NUM_HOST_PORTS-1:0]                  hl_tx_snp_valid,
    output logic [NUM_HOST_PORTS-1:0]                  hl_tx_snp_opcode,
    output logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_snp_line,
    input  logic [NUM_HOST_PORTS-1:0]                  hl_tx_snp_credit,

    output akm_line_req_forward_t [NUM_BANKS-1:0] bank_req_forward,
    input logic [NUM_BANKS-1:0] bank_req_ready,
    input akm_host_bank_forward_t [NUM_BANKS-1:0] bank_forward,
    output akm_host_bank_backward_t [NUM_BANKS-1:0] bank_backward,
    output akm_fault_forward_t fault_forward
);

  akm_cfg_if cfg_if ();
  akm_line_req_if bank_req_if[NUM_BANKS] ();
  akm_host_bank_if bank_if[NUM_BANKS] ();
  akm_fault_if fault_if ();

  assign cfg_if.cfg = cfg;

  // Bank sides
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign bank_req_forward[bank].valid = bank_req_if[bank].valid;
    assign bank_req_forward[bank].req = bank_req_if[bank].req;
    assign bank_req_if[bank].ready = bank_req_ready[bank];

    assign bank_if[bank].grant_valid = bank_forward[bank].grant_valid;
    assign bank_if[bank].grant = bank_forward[bank].grant;
    assign bank_if[bank].snoop_valid = bank_forward[bank].snoop_valid;
    assign bank_if[bank].snoop = bank_forward[bank].snoop;
    assign bank_backward[bank].grant_ready = bank_if[bank].grant_ready;
    assign bank_backward[bank].snoop_ready = bank_if[bank].snoop_ready;
    assign bank_backward[bank].snoop_done_valid = bank_if[bank].snoop_done_valid;
    assign bank_backward[bank].snoop_done = bank_if[bank].snoop_done;
    assign bank_backward[bank].goack_valid = bank_if[bank].goack_valid;
    assign bank_backward[bank].goack_line = bank_if[bank].goack_line;
  end

  assign fault_forward.valid = fault_if.valid;
  assign fault_forward.fault = fault_if.fault;

  akm_host_agent u_host_agent (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_if),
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
      .bank_req(bank_req_if),
      .bank(bank_if),
      .fault(fault_if)
  );

endmodule
