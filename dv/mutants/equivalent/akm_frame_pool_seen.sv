// The frame pool as the migration engine reads it: take_err counts only with take_done
module akm_frame_pool_seen
  import akm_pkg::*;
  import akm_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [      FRAME_W-1:0] frame_table_base,
    input logic [      FRAME_W-1:0] frame_first,
    input logic [FRAME_COUNT_W-1:0] frame_count,
    input logic                     rebuild_done,

    input  logic [NUM_TENANTS-1:0] avail,
    input  logic                   take_valid,
    input  logic [   TENANT_W-1:0] take_tenant,
    input  logic [     PAGE_W-1:0] take_page,
    output logic                   take_done,
    output logic                   take_err_seen,
    output logic [    FRAME_W-1:0] take_frame,
    input  logic                   free_valid,
    output logic                   free_ready,
    input  logic [    FRAME_W-1:0] free_frame,
    input  logic [   TENANT_W-1:0] free_tenant,

    output logic                     grant_open,
    output logic                     take_fire,
    output logic                     take_return,
    output logic [     TENANT_W-1:0] take_return_tenant,
    output logic                     release_valid,
    output logic [     TENANT_W-1:0] release_tenant,
    output logic                     freed,
    output logic [FRAME_COUNT_W-1:0] dropped,

    output logic                            req_valid,
    input  logic                            req_ready,
    output akm_frame_req_t                  req,
    input  logic                            answer_valid,
    input  logic           [     CTX_W-1:0] answer_ctx,
    input  logic                            answer_err,
    input  logic           [    DATA_W-1:0] answer_data,
    input  logic           [HBM_LINE_W-1:0] answer_line,

    output logic                  fault_valid,
    output logic [  TENANT_W-1:0] fault_tenant,
    output logic [HBM_LINE_W-1:0] fault_line
);

  logic take_err;

  akm_frame_pool u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .frame_table_base(frame_table_base),
      .frame_first(frame_first),
      .frame_count(frame_count),
      .rebuild_done(rebuild_done),
      .avail(avail),
      .take_valid(take_valid),
      .take_tenant(take_tenant),
      .take_page(take_page),
      .take_done(take_done),
      .take_err(take_err),
      .take_frame(take_frame),
      .free_valid(free_valid),
      .free_ready(free_ready),
      .free_frame(free_frame),
      .free_tenant(free_tenant),
      .grant_open(grant_open),
      .take_fire(take_fire),
      .take_return(take_return),
      .take_return_tenant(take_return_tenant),
      .release_valid(release_valid),
      .release_tenant(release_tenant),
      .freed(freed),
      .dropped(dropped),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req(req),
      .answer_valid(answer_valid),
      .answer_ctx(answer_ctx),
      .answer_err(answer_err),
      .answer_data(answer_data),
      .answer_line(answer_line),
      .fault_valid(fault_valid),
      .fault_tenant(fault_tenant),
      .fault_line(fault_line)
  );

  assign take_err_seen = take_done && take_err;

endmodule
