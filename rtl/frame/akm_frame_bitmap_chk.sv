// Checker bound to the accessed-bitmap cache
module akm_frame_bitmap_chk
  import akm_pkg::*;
  import akm_frame_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [     NUM_BANKS-1:0]                    lane_valid,
    input logic [     NUM_BANKS-1:0]                    lane_ready,
    input logic [     NUM_BANKS-1:0][      FRAME_W-1:0] lane_frame,
    input logic [     NUM_BANKS-1:0]                    report_push,
    input logic [     NUM_BANKS-1:0]                    queue_room,
    input logic [BITMAP_ENTRIES-1:0]                    entry_valid,
    input logic [BITMAP_ENTRIES-1:0][BITMAP_LINE_W-1:0] tag,
    input logic                                         hand_ready,
    input logic                                         hand_want
);

  // Every report finds room in its queue
  report_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (report_push & ~queue_room) == '0)
  else $error("%m: accessed-bit report lost, queues %b full", report_push & ~queue_room);

  // A lane holds a report that was refused
  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_lane
    akm_handshake_chk #(
        .WIDTH(FRAME_W)
    ) u_report_chk (
        .clk(clk),
        .rst_n(rst_n),
        .valid(lane_valid[lane]),
        .ready(lane_ready[lane]),
        .payload(lane_frame[lane])
    );
  end

  // One entry per bitmap line
  for (genvar first = 0; first < BITMAP_ENTRIES; first++) begin : g_first
    for (genvar second = first + 1; second < BITMAP_ENTRIES; second++) begin : g_second
      line_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          entry_valid[first] && entry_valid[second] |-> tag[first] != tag[second])
      else $error("%m: entries %0d and %0d both hold line %h", first, second, tag[first]);
    end
  end

  ready_when_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) hand_ready |-> hand_want)
  else $error("%m: hand_ready without hand_want");

endmodule

bind akm_frame_bitmap akm_frame_bitmap_chk u_akm_frame_bitmap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lane_valid(lane_valid),
    .lane_ready(lane_ready),
    .lane_frame(lane_frame),
    .report_push(report_push),
    .queue_room(queue_room),
    .entry_valid(entry_valid),
    .tag(tag),
    .hand_ready(hand_ready),
    .hand_want(hand_want)
);
