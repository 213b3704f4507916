// Checker bound to akm_mem_port: every released ID goes back to the source that took it.
module akm_mem_ids_sva
  import akm_pkg::*;
#(
    parameter int unsigned POOL_ENTRIES = 128,
    localparam int unsigned POOL_ID_W = $clog2(POOL_ENTRIES)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 read_issue,
    input logic [POOL_ID_W-1:0] read_id,
    input logic [MEM_SRC_W-1:0] read_issue_source,
    input logic                 read_release,
    input logic [POOL_ID_W-1:0] read_release_id,
    input logic [MEM_SRC_W-1:0] read_offer_source,
    input logic                 write_take,
    input logic [POOL_ID_W-1:0] write_id,
    input logic [MEM_SRC_W-1:0] write_take_source,
    input logic                 write_release,
    input logic [POOL_ID_W-1:0] write_release_id,
    input logic [MEM_SRC_W-1:0] write_offer_source
);

  logic [MEM_SRC_W-1:0] read_taker [POOL_ENTRIES];
  logic [MEM_SRC_W-1:0] write_taker[POOL_ENTRIES];

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_taker[read_id] <= read_issue_source;
    end
    if (write_take) begin
      write_taker[write_id] <= write_take_source;
    end
  end

  read_release_to_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_release |-> read_taker[read_release_id] == read_offer_source)
  else $error("%m: read ID %0d handed to source %0d", read_release_id, read_offer_source);

  write_release_to_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_release |-> write_taker[write_release_id] == write_offer_source)
  else $error("%m: write ID %0d handed to source %0d", write_release_id, write_offer_source);

endmodule

bind akm_mem_port akm_mem_ids_sva #(
    .POOL_ENTRIES(POOL_ENTRIES)
) u_akm_mem_ids_sva (
    .clk(clk),
    .rst_n(rst_n),
    .read_issue(read_issue),
    .read_id(read_id),
    .read_issue_source(read_issue_source),
    .read_release(read_release),
    .read_release_id(read_release_id),
    .read_offer_source(read_offer_source),
    .write_take(write_take),
    .write_id(write_id),
    .write_take_source(write_accept_source),
    .write_release(write_release),
    .write_release_id(write_release_id),
    .write_offer_source(write_offer_source)
);
