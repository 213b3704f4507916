// Rules on one host-link port for the messages the block sends
module tb_host_chk
  import akm_pkg::*;
  import tb_top_pkg::*;
#(
    parameter string NAME = "host"
) (
    input logic rst_n,
    tb_host_if link
);

  // Starts high so that the first edge, before any reset edge, is not judged
  logic out_of_reset = 1'b1;

  always_ff @(posedge link.clk) out_of_reset <= rst_n;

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
