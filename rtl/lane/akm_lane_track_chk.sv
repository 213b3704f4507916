// Checker bound to the access tracker of every lane
module akm_lane_track_chk
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     issue_valid,
    input logic                                     issue_write,
    input logic [LANE_TAG_W-1:0]                    issue_tag,
    input logic                                     rsp_valid,
    input logic                                     rsp_write,
    input logic [LANE_TAG_W-1:0]                    rsp_tag,
    input logic                                     rsp_final,
    input logic                                     rsp_colour,
    input logic [           1:0][LANE_FLIGHT_W-1:0] colour_count
);

  logic [LANE_WRITES-1:0] write_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_out <= '0;
    end else begin
      if (rsp_final && rsp_write) begin
        write_out[write_index_of(rsp_tag)] <= 1'b0;
      end
      if (issue_valid && issue_write) begin
        write_out[write_index_of(issue_tag)] <= 1'b1;
      end
    end
  end

  // Write records are kept by the low tag bits, so those must be unique
  write_index_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_write |-> !write_out[write_index_of(
      issue_tag
  )])
  else $error("%m: write tag %h shares its record with a write still out", issue_tag);

  write_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_write |-> write_out[write_index_of(
      rsp_tag
  )])
  else $error("%m: B for tag %h with no write out", rsp_tag);

  // Epoch counters never underflow or wrap
  colour_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> colour_count[rsp_colour] != '0)
  else $error("%m: answer of colour %0d with none counted", rsp_colour);

  colour_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (colour_count[0] != '1) && (colour_count[1] != '1))
  else $error("%m: epoch counter full");

endmodule

bind akm_lane_track akm_lane_track_chk u_akm_lane_track_chk (
    .clk(clk),
    .rst_n(rst_n),
    .issue_valid(issue_valid),
    .issue_write(issue_write),
    .issue_tag(issue_tag),
    .rsp_valid(rsp_valid),
    .rsp_write(rsp_write),
    .rsp_tag(rsp_tag),
    .rsp_final(rsp_final),
    .rsp_colour(rsp_colour),
    .colour_count(colour_count)
);
