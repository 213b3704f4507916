// Checker bound to akm_host_agent: nothing is sent on a tx channel without a credit.
module akm_host_credit_sva
  import akm_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [NUM_HOST_PORTS-1:0] hl_tx_rsp_valid,
    input logic [NUM_HOST_PORTS-1:0] hl_tx_rsp_credit,
    input logic [NUM_HOST_PORTS-1:0] hl_tx_dat_valid,
    input logic [NUM_HOST_PORTS-1:0] hl_tx_dat_credit,
    input logic [NUM_HOST_PORTS-1:0] hl_tx_snp_valid,
    input logic [NUM_HOST_PORTS-1:0] hl_tx_snp_credit
);

  // Credits the host has given and not yet seen used, per port and channel
  for (genvar p = 0; p < NUM_HOST_PORTS; p++) begin : g_port
    int rsp_credits;
    int dat_credits;
    int snp_credits;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rsp_credits <= 0;
        dat_credits <= 0;
        snp_credits <= 0;
      end else begin
        rsp_credits <= rsp_credits + int'(hl_tx_rsp_credit[p]) - int'(hl_tx_rsp_valid[p]);
        dat_credits <= dat_credits + int'(hl_tx_dat_credit[p]) - int'(hl_tx_dat_valid[p]);
        snp_credits <= snp_credits + int'(hl_tx_snp_credit[p]) - int'(hl_tx_snp_valid[p]);
      end
    end

    tx_rsp_has_credit :
    assert property (@(posedge clk) disable iff (!rst_n) hl_tx_rsp_valid[p] |-> rsp_credits > 0)
    else $error("%m: tx_rsp sent on port %0d without a credit", p);

    tx_dat_has_credit :
    assert property (@(posedge clk) disable iff (!rst_n) hl_tx_dat_valid[p] |-> dat_credits > 0)
    else $error("%m: tx_dat sent on port %0d without a credit", p);

    tx_snp_has_credit :
    assert property (@(posedge clk) disable iff (!rst_n) hl_tx_snp_valid[p] |-> snp_credits > 0)
    else $error("%m: tx_snp sent on port %0d without a credit", p);
  end

endmodule

bind akm_host_agent akm_host_credit_sva u_akm_host_credit_sva (
    .clk(clk),
    .rst_n(rst_n),
    .hl_tx_rsp_valid(hl_tx_rsp_valid),
    .hl_tx_rsp_credit(hl_tx_rsp_credit),
    .hl_tx_dat_valid(hl_tx_dat_valid),
    .hl_tx_dat_credit(hl_tx_dat_credit),
    .hl_tx_snp_valid(hl_tx_snp_valid),
    .hl_tx_snp_credit(hl_tx_snp_credit)
);
