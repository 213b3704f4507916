// Checker bound to akm_host_grant_queue.
module akm_host_grant_queue_chk
  import akm_pkg::*;
#(
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic pop_valid,
    input logic pop_ready,
    input akm_host_grant_t pop_data,
    input logic [COUNT_W-1:0] stored
);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> int'(stored) < int'(DEPTH))
  else $error("%m: grant pushed into a full queue");

  akm_handshake_chk #(
      .WIDTH($bits(akm_host_grant_t))
  ) u_pop_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(pop_valid),
      .ready(pop_ready),
      .payload(pop_data)
  );

endmodule

bind akm_host_grant_queue akm_host_grant_queue_chk #(
    .DEPTH(DEPTH)
) u_akm_host_grant_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(push_valid),
    .pop_valid(pop_valid),
    .pop_ready(pop_ready),
    .pop_data(pop_data),
    .stored(stored)
);
