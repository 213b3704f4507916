// The copy path of the migration engine with its memory interface on flat ports
module akm_mig_copy_flat
  import akm_pkg::*;
  import akm_mig_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [FRAME_W-1:0] remap_base,

    input logic [MIG_SLOTS-1:0][ PAGE_W-1:0] slot_page,
    input logic [MIG_SLOTS-1:0][FRAME_W-1:0] slot_frame,
    input logic [MIG_SLOTS-1:0]              slot_demote,

    input  logic [MIG_SLOTS-1:0] table_req,
    output logic [MIG_SLOTS-1:0] table_grant,

    input  logic [   MIG_SLOTS-1:0] table_read_hold,
    input  logic                    table_write_busy,
    input  logic [TABLE_LINE_W-1:0] table_write_line,
    output logic                    table_read_busy,
    output logic [TABLE_LINE_W-1:0] table_read_line,
    output logic                    table_read_start,
    output logic [TABLE_LINE_W-1:0] table_start_line,

    input  logic [OPS-1:0]                     issue_req,
    input  logic [OPS-1:0][LINE_IN_PAGE_W-1:0] issue_line,
    input  logic [OPS-1:0][      BUFFER_W-1:0] issue_buffer,
    output logic [OPS-1:0]                     issue_grant,
    input  logic [OPS-1:0]                     issue_raced,

    output logic [           OPS-1:0] query_done,
    output logic                      query_busy,
    output logic [LINE_IN_PAGE_W-1:0] query_line,
    output logic [      BUFFER_W-1:0] query_buffer,

    input  logic [OPS-1:0]                     write_req,
    input  logic [OPS-1:0][LINE_IN_PAGE_W-1:0] write_line,
    input  logic [OPS-1:0][      BUFFER_W-1:0] write_buffer,
    output logic [OPS-1:0]                     write_grant,

    output logic             [     MIG_SLOTS-1:0] table_rsp_valid,
    output logic             [           OPS-1:0] read_rsp_valid,
    output logic             [           OPS-1:0] write_rsp_valid,
    output logic                                  rsp_err,
    output akm_remap_entry_t                      rsp_entry,
    output logic             [      BUFFER_W-1:0] rsp_buffer,
    output logic             [LINE_IN_PAGE_W-1:0] rsp_line,

    output logic [NUM_BANKS-1:0]                  wbb_valid,
    output logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] wbb_line,
    input  logic [NUM_BANKS-1:0]                  wbb_busy,

    output logic         mem_req_valid,
    input  logic         mem_req_ready,
    output akm_mem_req_t mem_req,
    input  logic         mem_rsp_valid,
    input  akm_mem_rsp_t mem_rsp
);

  akm_mem_if mem ();

  assign mem_req_valid = mem.req_valid;
  assign mem.req_ready = mem_req_ready;
  assign mem_req = mem.req;
  assign mem.rsp_valid = mem_rsp_valid;
  assign mem.rsp = mem_rsp;

  akm_mig_copy u_copy (
      .clk(clk),
      .rst_n(rst_n),
      .remap_base(remap_base),
      .slot_page(slot_page),
      .slot_frame(slot_frame),
      .slot_demote(slot_demote),
      .table_req(table_req),
      .table_grant(table_grant),
      .table_read_hold(table_read_hold),
      .table_write_busy(table_write_busy),
      .table_write_line(table_write_line),
      .table_read_busy(table_read_busy),
      .table_read_line(table_read_line),
      .table_read_start(table_read_start),
      .table_start_line(table_start_line),
      .issue_req(issue_req),
      .issue_line(issue_line),
      .issue_buffer(issue_buffer),
      .issue_grant(issue_grant),
      .issue_raced(issue_raced),
      .query_done(query_done),
      .query_busy(query_busy),
      .query_line(query_line),
      .query_buffer(query_buffer),
      .write_req(write_req),
      .write_line(write_line),
      .write_buffer(write_buffer),
      .write_grant(write_grant),
      .table_rsp_valid(table_rsp_valid),
      .read_rsp_valid(read_rsp_valid),
      .write_rsp_valid(write_rsp_valid),
      .rsp_err(rsp_err),
      .rsp_entry(rsp_entry),
      .rsp_buffer(rsp_buffer),
      .rsp_line(rsp_line),
      .wbb_valid(wbb_valid),
      .wbb_line(wbb_line),
      .wbb_busy(wbb_busy),
      .mem(mem)
  );

endmodule
