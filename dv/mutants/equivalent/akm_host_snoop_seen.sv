// The snoop sender as the host sees it: the opcode counts only with tx_snp_valid
module akm_host_snoop_seen
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         [NUM_BANKS-1:0] snoop_valid,
    input  akm_d2h_snp_t [NUM_BANKS-1:0] snoop,
    output logic         [NUM_BANKS-1:0] snoop_pop,

    input  logic                   snp_credit_in,
    output logic                   tx_snp_valid,
    output logic                   tx_snp_opcode_seen,
    output logic [LINE_ADDR_W-1:0] tx_snp_line,
    output logic                   credit_fault,

    input  logic                   rsp_valid,
    input  logic                   rsp_shared,
    input  logic                   rsp_dirty,
    input  logic [LINE_ADDR_W-1:0] rsp_line,
    output logic                   rsp_fault,

    input  logic                   sdat_valid,
    input  logic [LINE_ADDR_W-1:0] sdat_line,
    input  logic [     DATA_W-1:0] sdat_data,
    output logic                   sdat_fault,

    output logic            done_valid,
    output akm_snoop_done_t done,
    input  logic            done_taken
);

  logic tx_snp_opcode;

  akm_host_snoop u_snoop (
      .clk(clk),
      .rst_n(rst_n),
      .snoop_valid(snoop_valid),
      .snoop(snoop),
      .snoop_pop(snoop_pop),
      .snp_credit_in(snp_credit_in),
      .tx_snp_valid(tx_snp_valid),
      .tx_snp_opcode(tx_snp_opcode),
      .tx_snp_line(tx_snp_line),
      .credit_fault(credit_fault),
      .rsp_valid(rsp_valid),
      .rsp_shared(rsp_shared),
      .rsp_dirty(rsp_dirty),
      .rsp_line(rsp_line),
      .rsp_fault(rsp_fault),
      .sdat_valid(sdat_valid),
      .sdat_line(sdat_line),
      .sdat_data(sdat_data),
      .sdat_fault(sdat_fault),
      .done_valid(done_valid),
      .done(done),
      .done_taken(done_taken)
  );

  assign tx_snp_opcode_seen = tx_snp_valid && tx_snp_opcode;

endmodule
