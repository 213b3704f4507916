// Rules on one host-link port for the messages the block sends
module tb_host_chk
  import akm_pkg::*;
  import tb_top_pkg::*;
#(
    parameter string NAME = "host"
) (
    input logic rst_n,
    input logic block_rst_n,
    tb_host_if link
);

  // Starts high so that the first edge, before any reset edge, is not judged
  logic out_of_reset = 1'b1;

  always_ff @(posedge link.clk) out_of_reset <= rst_n;

  // The block's outputs reach the interface at the first falling edge
  logic outputs_seen = 1'b0;

  always @(negedge link.clk) outputs_seen <= 1'b1;

  // A GO_S or GO_E and its data beat leave together
  go_with_data :
  assert property (@(posedge link.clk) disable iff (!rst_n)
                   link.tx_rsp_valid && link.tx_rsp_opcode inside {DRSP_GO_S, DRSP_GO_E} |->
                   link.tx_dat_valid && link.tx_dat_line == link.tx_rsp_line)
  else tb_log::error($sformatf("%s: GO without its data beat", NAME));

  data_with_go :
  assert property (@(posedge link.clk) disable iff (!rst_n)
                   link.tx_dat_valid |->
                   link.tx_rsp_valid && link.tx_rsp_opcode inside {DRSP_GO_S, DRSP_GO_E})
  else tb_log::error($sformatf("%s: data beat without a GO", NAME));

  quiet_in_reset :
  assert property (@(posedge link.clk) !rst_n && !out_of_reset |->
                   !link.tx_rsp_valid && !link.tx_dat_valid && !link.tx_snp_valid
                   && !link.rx_req_credit && !link.rx_dat_credit && !link.link_up)
  else tb_log::error($sformatf("%s: message, credit or link_up in reset", NAME));

  // From the cycle in which the block's own rst_n falls, half a cycle after rst_n
  quiet_from_fall :
  assert property (@(posedge link.clk) outputs_seen && !block_rst_n |->
                   !link.tx_rsp_valid && !link.tx_dat_valid && !link.tx_snp_valid
                   && !link.rx_req_credit && !link.rx_dat_credit)
  else
    tb_log::error($sformatf(
                  "%s: with rst_n low rsp valid %b (opcode %0d) dat valid %b snp valid %b req credit %b data credit %b",
                  NAME,
                  link.tx_rsp_valid,
                  link.tx_rsp_opcode,
                  link.tx_dat_valid,
                  link.tx_snp_valid,
                  link.rx_req_credit,
                  link.rx_dat_credit
                  ));

  known :
  assert property (@(posedge link.clk) disable iff (!rst_n) !$isunknown(
      {
        link.tx_rsp_valid,
        link.tx_dat_valid,
        link.tx_snp_valid,
        link.rx_req_credit,
        link.rx_dat_credit,
        link.link_up
      }
  ))
  else tb_log::error($sformatf("%s: X on a valid, credit or link_up", NAME));

  // Once up, the link stays up until the next reset
  link_stays_up :
  assert property (@(posedge link.clk) disable iff (!rst_n || !out_of_reset)
                   link.link_up |=> link.link_up)
  else tb_log::error($sformatf("%s: link_up fell out of reset", NAME));

endmodule
