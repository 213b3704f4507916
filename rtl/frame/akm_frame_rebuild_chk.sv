// Checker bound to the rebuild scan
module akm_frame_rebuild_chk
  import akm_pkg::*;
  import akm_frame_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [REBUILD_WINDOW_W:0] issue_seq,
    input logic [REBUILD_WINDOW_W:0] head_seq,
    input logic [         CHECK_W:0] check_count,
    input logic [         CHECK_W:0] unread_count,
    input logic                      rebuild_done
);

  window_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (REBUILD_WINDOW_W + 1)'(issue_seq - head_seq) <= (REBUILD_WINDOW_W + 1)'(REBUILD_WINDOW))
  else $error("%m: window pointers out of order (%0d, %0d)", issue_seq, head_seq);

  ring_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (check_count <= (CHECK_W + 1)'(CHECK_DEPTH)) && (unread_count <= check_count))
  else $error("%m: check ring count %0d unread %0d", check_count, unread_count);

  done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) rebuild_done |=> rebuild_done)
  else $error("%m: rebuild_done fell");

endmodule

bind akm_frame_rebuild akm_frame_rebuild_chk u_akm_frame_rebuild_chk (
    .clk(clk),
    .rst_n(rst_n),
    .issue_seq(issue_seq),
    .head_seq(head_seq),
    .check_count(check_count),
    .unread_count(unread_count),
    .rebuild_done(rebuild_done)
);
