// One host-link port seen from the host model
interface tb_host_if
  import akm_pkg::*;
(
    input logic clk
);

  logic link_up;
  logic host_ready;

  // Host to block
  logic rx_req_valid;
  logic [2:0] rx_req_opcode;
  logic [LINE_ADDR_W-1:0] rx_req_line;
  logic [TENANT_W-1:0] rx_req_tenant;
  logic rx_req_credit;

  logic rx_rsp_valid;
  logic [1:0] rx_rsp_opcode;
  logic rx_rsp_dirty;
  logic [LINE_ADDR_W-1:0] rx_rsp_line;

  logic rx_dat_valid;
  logic rx_dat_kind;
  logic [LINE_ADDR_W-1:0] rx_dat_line;
  logic [STRB_W-1:0] rx_dat_be;
  logic [DATA_W-1:0] rx_dat_data;
  logic rx_dat_credit;

  // Block to host
  logic tx_rsp_valid;
  logic [1:0] tx_rsp_opcode;
  logic [LINE_ADDR_W-1:0] tx_rsp_line;
  logic tx_rsp_credit;

  logic tx_dat_valid;
  logic [LINE_ADDR_W-1:0] tx_dat_line;
  logic [DATA_W-1:0] tx_dat_data;
  logic tx_dat_credit;

  logic tx_snp_valid;
  logic tx_snp_opcode;
  logic [LINE_ADDR_W-1:0] tx_snp_line;
  logic tx_snp_credit;

endinterface
