// Checker bound to every migration slot: copy and commit rules
module akm_mig_slot_chk
  import akm_pkg::*;
  import akm_mig_pkg::*;
#(
    parameter  int unsigned LINES   = LINES_PER_PAGE,
    parameter  int unsigned BUFFERS = MIG_COPY_BUFFERS,
    parameter  int unsigned LANES   = NUM_BANKS,
    localparam int unsigned LINE_W  = $clog2(LINES)
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input akm_mig_state_e                                 state,
    input logic           [        LINES-1:0]             copied,
    input logic           [        LINES-1:0]             copy_busy,
    input logic           [        LINES-1:0]             lane_busy,
    input logic           [      BUFFERS-1:0]             buffer_free,
    input logic           [      BUFFERS-1:0]             buffer_ready,
    input logic           [OUTSTANDING_W-1:0]             outstanding,
    input logic                                           issue_req,
    input logic                                           issue_grant,
    input logic           [       LINE_W-1:0]             issue_line,
    input logic                                           issue_raced,
    input logic                                           query_done,
    input logic                                           query_busy,
    input logic           [        LANES-1:0]             lane_write_seen,
    input logic           [        LANES-1:0][LINE_W-1:0] lane_line,
    input logic           [        LANES-1:0]             lane_write_proceed,
    input logic           [        LANES-1:0]             wdone_valid,
    input logic           [        LANES-1:0][LINE_W-1:0] wdone_line,
    input logic                                           alloc,
    input logic                                           write_rsp_valid,
    input logic           [       LINE_W-1:0]             write_rsp_line,
    input logic                                           visible
);

  logic issue_race;

  always_comb begin
    issue_race = 1'b0;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      if (lane_write_seen[lane] && (lane_line[lane] == issue_line)) begin
        issue_race = 1'b1;
      end
    end
  end

  // Lane writes that went to the source only and have not finished
  logic [LINES-1:0] source_only;

  always_ff @(posedge clk) begin
    if (!rst_n || ((state == SLOT_IDLE) && alloc)) begin
      source_only <= '0;
    end else begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        if (wdone_valid[lane]) begin
          source_only[wdone_line[lane]] <= 1'b0;
        end
      end
      for (int lane = 0; lane < int'(LANES); lane++) begin
        if (lane_write_proceed[lane] && !copied[lane_line[lane]]) begin
          source_only[lane_line[lane]] <= 1'b1;
        end
      end
    end
  end

  // No line is copied while a write that reached only its source is in flight
  no_write_lost :
  assert property (@(posedge clk) disable iff (!rst_n) (source_only & copied) == '0)
  else $error("%m: lines %h copied with a source-only write in flight", source_only & copied);

  // Commit only once every line is copied and every lane write has drained
  commit_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == SLOT_COMMIT) || (state == SLOT_COMMIT_WAIT) || (state == SLOT_SHOOT)
      |-> (&copied) && (lane_busy == '0))
  else $error("%m: commit with copied %h and lane writes %h", copied, lane_busy);

  // A copy read never overlaps a lane write of its line
  issue_without_lane_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_req && issue_grant |-> !lane_busy[issue_line] && !copied[issue_line]
      && !copy_busy[issue_line])
  else $error("%m: copy read of line %0d with a lane write in flight", issue_line);

  // A copy read granted with a lane write of its line in the same cycle is
  // marked, and the copy path returns it as held back
  raced_read_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_req && issue_grant && issue_race |=> issue_raced)
  else $error("%m: copy read of line %0d raced by a lane write and not marked", $past(issue_line));

  raced_read_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) issue_raced |=> query_done && query_busy)
  else $error("%m: raced copy read reached the memory queue");

  // A line becomes copied only through its own copy
  for (genvar line = 0; line < LINES; line++) begin : g_line
    copied_from_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        !copied[line] && (state != SLOT_IDLE) ##1 copied[line] |-> $past(
        copy_busy[line]
    ))
    else $error("%m: line %0d copied without a copy in flight", line);
  end

  buffers_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (buffer_free & buffer_ready) == '0)
  else $error("%m: buffer both free and holding data");

  answers_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_rsp_valid && (state == SLOT_COPY) |-> copy_busy[write_rsp_line])
  else $error("%m: copy write answer for line %0d without a copy", write_rsp_line);

  outstanding_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding) <= BUFFERS + LINES)
  else $error("%m: %0d accesses outstanding", outstanding);

  invisible_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (state == SLOT_IDLE) |-> !visible)
  else $error("%m: idle slot visible");

endmodule

bind akm_mig_slot akm_mig_slot_chk #(
    .LINES  (LINES),
    .BUFFERS(BUFFERS),
    .LANES  (LANES)
) u_akm_mig_slot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state(state),
    .copied(copied),
    .copy_busy(copy_busy),
    .lane_busy(lane_busy),
    .buffer_free(buffer_free),
    .buffer_ready(buffer_ready),
    .outstanding(outstanding),
    .issue_req(issue_req),
    .issue_grant(issue_grant),
    .issue_line(issue_line),
    .issue_raced(issue_raced),
    .query_done(query_done),
    .query_busy(query_busy),
    .lane_write_seen(lane_write_seen),
    .lane_line(lane_line),
    .lane_write_proceed(lane_write_proceed),
    .wdone_valid(wdone_valid),
    .wdone_line(wdone_line),
    .alloc(alloc),
    .write_rsp_valid(write_rsp_valid),
    .write_rsp_line(write_rsp_line),
    .visible(visible)
);
