// Single-port use of the data sub-banks, bound into every akm_bank_data
module akm_bank_data_chk
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       s4_access,
    input logic [1:0] s4_group,
    input logic       s5_write,
    input logic [1:0] s5_group
);

  // The slot after a writer, and the port check in S3, keep these apart
  data_port_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      s4_access && s5_write |-> s4_group != s5_group)
  else $error("%m: two data accesses on one sub-bank");

endmodule

bind akm_bank_data akm_bank_data_chk u_akm_bank_data_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s4_access(s4_access),
    .s4_group(s4_action.way[BANK_WAY_W-1-:2]),
    .s5_write(s5_late_write),
    .s5_group(s5_action.way[BANK_WAY_W-1-:2])
);
