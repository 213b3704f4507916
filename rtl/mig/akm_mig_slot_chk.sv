// Checker bound to every migration slot: copy and commit rules
module akm_mig_slot_chk
  import akm_pkg::*;
  import akm_mig_pkg::*;
#(
    parameter  int unsigned LINES   = LINES_PER_PAGE,
    parameter  int unsigned BUFFERS = MIG_COPY_BUFFERS,
    parameter  int unsigned LANES   = NUM_BANKS,
    localparam int unsigned LINE_W  = $clog2(LINES),
    localparam int unsigned BUF_W   = $clog2(BUFFERS)
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input akm_mig_state_e                                 state,
    input logic           [        LINES-1:0]             copied,
    input logic           [        LINES-1:0]             copy_busy,
    input logic           [        LINES-1:0]             lane_busy,
    input logic           [      BUFFERS-1:0]             buffer_free,
    input logic           [      BUFFERS-1:0]             buffer_ready,
    input logic           [      BUFFERS-1:0][LINE_W-1:0] buffer_line,
    input logic           [OUTSTANDING_W-1:0]             outstanding,
    input logic                                           issue_req,
    input logic                                           issue_grant,
    input logic           [       LINE_W-1:0]             issue_line,
    input logic           [        BUF_W-1:0]             issue_buffer,
    input logic                                           issue_raced,
    input logic                                           candidate_valid,
    input logic           [       LINE_W-1:0]             candidate_line,
    input logic                                           query_done,
    input logic                                           query_busy,
    input logic           [        BUF_W-1:0]             query_buffer,
    input logic                                           read_rsp_valid,
    input logic           [        BUF_W-1:0]             read_rsp_buffer,
    input logic                                           write_req,
    input logic                                           write_grant,
    input logic           [       LINE_W-1:0]             write_line,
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

  // Copy reads at memory, copy writes out, and reads raced by a lane write
  logic [BUFFERS-1:0] read_out;
  logic [LINES-1:0] write_out;
  logic [BUFFERS-1:0] raced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_out <= '0;
      write_out <= '0;
      raced <= '0;
    end else begin
      if (read_rsp_valid) begin
        read_out[read_rsp_buffer] <= 1'b0;
      end
      if (query_done && !query_busy) begin
        read_out[query_buffer] <= 1'b1;
      end
      if (write_rsp_valid) begin
        write_out[write_rsp_line] <= 1'b0;
      end
      if (write_req && write_grant) begin
        write_out[write_line] <= 1'b1;
      end
      if (query_done) begin
        raced[query_buffer] <= 1'b0;
      end
      if (issue_req && issue_grant) begin
        raced[issue_buffer] <= issue_race;
      end
    end
  end

  logic copying;
  logic settled;
  logic fresh;
  logic committing;
  logic [LINES-1:0] held_lines;
  logic lines_shared;

  assign copying = (state == SLOT_COPY);
  assign settled = (state != SLOT_COPY) && (state != SLOT_ABORT);
  assign fresh = (state == SLOT_CHECK) || (state == SLOT_READ) || (state == SLOT_TAKE) ||
      (state == SLOT_TAKE_WAIT);
  assign committing = (state == SLOT_COMMIT) || (state == SLOT_COMMIT_WAIT) ||
      (state == SLOT_SHOOT);

  always_comb begin
    held_lines = write_out;
    lines_shared = 1'b0;
    for (int buffer = 0; buffer < int'(BUFFERS); buffer++) begin
      if (!buffer_free[buffer]) begin
        lines_shared = lines_shared || held_lines[buffer_line[buffer]];
        held_lines[buffer_line[buffer]] = 1'b1;
      end
    end
  end

  // Invariants that make the copy and commit rules inductive
  state_known :
  assert property (@(posedge clk) disable iff (!rst_n) state <= SLOT_FREE)
  else $error("%m: state %0d unknown", state);

  source_only_in_lane :
  assert property (@(posedge clk) disable iff (!rst_n) (source_only & ~lane_busy) == '0)
  else $error("%m: source-only write %h not in lane_busy", source_only & ~lane_busy);

  raced_in_query :
  assert property (@(posedge clk) disable iff (!rst_n)
      (raced & (buffer_free | buffer_ready | read_out)) == '0)
  else $error("%m: raced read in buffers %h past the bank query", raced);

  read_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_out & (buffer_free | buffer_ready)) == '0)
  else $error("%m: buffers %h free or full with a read out", read_out);

  outstanding_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(outstanding) == $countones(read_out) + $countones(write_out))
  else $error("%m: outstanding %0d with reads %h and writes %h", outstanding, read_out, write_out);

  settled_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> (&buffer_free) && (read_out == '0) && (write_out == '0) && (lane_busy == '0))
  else $error("%m: state %0d with copies or lane writes left", state);

  fresh_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      fresh |-> (copied == '0) && (copy_busy == '0))
  else $error("%m: state %0d with copied %h busy %h", state, copied, copy_busy);

  committing_clear :
  assert property (@(posedge clk) disable iff (!rst_n) committing |-> copy_busy == '0)
  else $error("%m: commit with copies %h busy", copy_busy);

  copy_busy_held :
  assert property (@(posedge clk) disable iff (!rst_n) copying |-> copy_busy == held_lines)
  else $error("%m: copy_busy %h but copies hold %h", copy_busy, held_lines);

  copied_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) copying |-> (copied & copy_busy) == '0)
  else $error("%m: lines %h copied and busy", copied & copy_busy);

  candidate_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      copying && candidate_valid |-> !copied[candidate_line] && !copy_busy[candidate_line])
  else $error("%m: candidate line %0d copied or busy", candidate_line);

  write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (write_out & lane_busy) == '0)
  else $error("%m: copy writes %h beside lane writes", write_out & lane_busy);

  copy_lines_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !lines_shared)
  else $error("%m: two copies of one line");

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_buffer
    copy_alone_unless_raced :
    assert property (@(posedge clk) disable iff (!rst_n)
        !buffer_free[buffer] && lane_busy[buffer_line[buffer]] |-> raced[buffer])
    else $error("%m: copy in buffer %0d beside a lane write of its line", buffer);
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
    .buffer_line(buffer_line),
    .outstanding(outstanding),
    .issue_req(issue_req),
    .issue_grant(issue_grant),
    .issue_line(issue_line),
    .issue_buffer(issue_buffer),
    .issue_raced(issue_raced),
    .candidate_valid(candidate_valid),
    .candidate_line(candidate_line),
    .query_done(query_done),
    .query_busy(query_busy),
    .query_buffer(query_buffer),
    .read_rsp_valid(read_rsp_valid),
    .read_rsp_buffer(read_rsp_buffer),
    .write_req(write_req),
    .write_grant(write_grant),
    .write_line(write_line),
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
