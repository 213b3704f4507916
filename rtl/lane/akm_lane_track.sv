// Accesses of one lane that are out at memory.
// Every access carries the epoch colour of its lookup until its answer, and
// we count the accesses of each colour. A write keeps a small record by its
// bank tag: whether a second write to a page copy's destination is still
// out, the error seen so far, and the slot and line to report to the
// migration engine once the last B is in.
module akm_lane_track
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // First access of a request leaving the route stage
    input logic                      issue_valid,
    input logic                      issue_write,
    input logic [    LANE_TAG_W-1:0] issue_tag,
    input logic                      issue_colour,
    input logic                      issue_both,
    input logic                      issue_tracked,
    input logic [    MIG_SLOT_W-1:0] issue_slot,
    input logic [LINE_IN_PAGE_W-1:0] issue_line_in_page,

    // Second write of a write to both places
    input logic second_valid,
    input logic second_colour,

    // Memory answer
    input logic                  rsp_valid,
    input logic                  rsp_write,
    input logic [LANE_TAG_W-1:0] rsp_tag,
    input logic                  rsp_failed,

    output logic                      rsp_final,
    output logic                      rsp_err,
    output logic                      rsp_tracked,
    output logic [    MIG_SLOT_W-1:0] rsp_slot,
    output logic [LINE_IN_PAGE_W-1:0] rsp_line_in_page,

    output logic [1:0] colour_busy
);

  localparam int unsigned TAGS = 1 << LANE_TAG_W;

  logic [TAGS-1:0] tag_colour;
  logic [1:0][LANE_FLIGHT_W-1:0] colour_count;

  logic [LANE_WRITES-1:0] write_second;
  logic [LANE_WRITES-1:0] write_err;
  logic [LANE_WRITES-1:0] write_tracked;
  logic [LANE_WRITES-1:0][MIG_SLOT_W-1:0] write_slot;
  logic [LANE_WRITES-1:0][LINE_IN_PAGE_W-1:0] write_line_in_page;

  logic [LANE_WRITE_W-1:0] issue_index;
  logic [LANE_WRITE_W-1:0] rsp_index;
  logic rsp_colour;
  logic rsp_second;

  assign issue_index = write_index_of(issue_tag);
  assign rsp_index = write_index_of(rsp_tag);

  // Answer of the first of two writes is absorbed
  assign rsp_second = rsp_write && write_second[rsp_index];
  assign rsp_final = rsp_valid && !rsp_second;
  assign rsp_err = rsp_failed || (rsp_write && write_err[rsp_index]);
  assign rsp_tracked = rsp_write && write_tracked[rsp_index];
  assign rsp_slot = write_slot[rsp_index];
  assign rsp_line_in_page = write_line_in_page[rsp_index];

  // Write records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_second <= '0;
    end else begin
      if (rsp_valid && rsp_second) begin
        write_second[rsp_index] <= 1'b0;
      end
      if (issue_valid && issue_write) begin
        write_second[issue_index] <= issue_both;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid && rsp_second) begin
      write_err[rsp_index] <= rsp_failed;
    end
    if (issue_valid && issue_write) begin
      write_err[issue_index] <= 1'b0;
      write_tracked[issue_index] <= issue_tracked;
      write_slot[issue_index] <= issue_slot;
      write_line_in_page[issue_index] <= issue_line_in_page;
    end
  end

  // Colours
  always_ff @(posedge clk) begin
    if (issue_valid) begin
      tag_colour[issue_tag] <= issue_colour;
    end
  end

  assign rsp_colour = tag_colour[rsp_tag];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      colour_count <= '0;
    end else begin
      for (int colour = 0; colour < 2; colour++) begin
        colour_count[colour] <= colour_count[colour]
            + LANE_FLIGHT_W'(issue_valid && (issue_colour == 1'(colour)))
            + LANE_FLIGHT_W'(second_valid && (second_colour == 1'(colour)))
            - LANE_FLIGHT_W'(rsp_valid && (rsp_colour == 1'(colour)));
      end
    end
  end

  for (genvar colour = 0; colour < 2; colour++) begin : g_busy
    assign colour_busy[colour] = (colour_count[colour] != '0);
  end

endmodule
