// Checker bound to the frame pool: no frame is handed out twice
module akm_frame_pool_chk
  import akm_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               rebuild_done,
    input logic               take_fire,
    input logic [FRAME_W-1:0] fifo_frame,
    input logic               fifo_push,
    input logic [FRAME_W-1:0] fifo_push_frame,
    input logic               take_done,
    input logic               take_err,
    input logic [FRAME_W-1:0] take_frame,
    input logic               take_busy,
    input logic               free_accept,
    input logic [FRAME_W-1:0] free_frame
);

  // Frames granted and not freed, frames whose entry write failed, and frames
  // waiting in the prefetch FIFO
  bit held_map[int unsigned];
  bit bad_map[int unsigned];
  bit queued_map[int unsigned];
  logic push_known;
  logic take_known;

  always_comb begin
    push_known = held_map.exists(int'(fifo_push_frame)) || bad_map.exists(int'(fifo_push_frame)) ||
        queued_map.exists(int'(fifo_push_frame));
    take_known = held_map.exists(int'(fifo_frame)) || bad_map.exists(int'(fifo_frame));
  end

  // The sets are updated in place, like a testbench model
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) begin
      held_map.delete();
      bad_map.delete();
      queued_map.delete();
    end else begin
      if (take_fire) begin
        queued_map.delete(int'(fifo_frame));
      end
      if (fifo_push) begin
        queued_map[int'(fifo_push_frame)] = 1'b1;
      end
      if (take_done && take_err) begin
        bad_map[int'(take_frame)] = 1'b1;
      end else if (take_done) begin
        held_map[int'(take_frame)] = 1'b1;
      end
      if (free_accept) begin
        held_map.delete(int'(free_frame));
      end
    end
  end
  // verilator lint_on BLKSEQ

  no_grant_twice :
  assert property (@(posedge clk) disable iff (!rst_n) take_fire |-> !take_known)
  else $error("%m: frame %0d granted while held or after its write failed", fifo_frame);

  no_frame_queued_twice :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !push_known)
  else $error("%m: frame %0d queued while held, failed or already queued", fifo_push_frame);

  no_grant_before_rebuild :
  assert property (@(posedge clk) disable iff (!rst_n) take_fire |-> rebuild_done)
  else $error("%m: frame granted before the rebuild finished");

  done_for_take :
  assert property (@(posedge clk) disable iff (!rst_n) take_done |-> $past(take_busy))
  else $error("%m: take_done without a take");

endmodule

bind akm_frame_pool akm_frame_pool_chk u_akm_frame_pool_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rebuild_done(rebuild_done),
    .take_fire(take_fire),
    .fifo_frame(fifo_frame),
    .fifo_push(fifo_push),
    .fifo_push_frame(fifo_push_frame),
    .take_done(take_done),
    .take_err(take_err),
    .take_frame(take_frame),
    .take_busy(take_busy),
    .free_accept(free_accept),
    .free_frame(free_frame)
);
