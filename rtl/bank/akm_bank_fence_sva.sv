// Flip fence rule of the bank pipeline, also proved in formal/fence
module akm_bank_fence_sva
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          fence_valid,
    input logic           [ PAGE_W-1:0]  fence_page,
    input logic                          s0_valid,
    input logic                          s0_park_failed,
    input akm_op_e                       s0_op,
    input logic                          s3_valid,
    input akm_pipe_kind_e                s3_kind,
    input logic                          s3_fill,
    input akm_op_e                       s3_op,
    input logic           [ PAGE_W-1:0]  s3_page,
    input logic                          s3_hit,
    input akm_mesi_e                     s3_hit_state,
    input logic                          done,
    input logic                          wait_now,
    input logic                          trk_alloc_valid,
    input logic                          claim_valid,
    input logic                          data_read,
    input logic                          data_write,
    input logic                          rd_rsp,
    input logic                          wr_rsp
);

  // The fence as it stood when the op now in S3 was in S2
  logic fence_before;
  logic [PAGE_W-1:0] fence_page_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_before <= 1'b0;
      fence_page_before <= '0;
    end else begin
      fence_before <= fence_valid;
      fence_page_before <= fence_page;
    end
  end

  logic device_miss;
  logic under_fence;
  logic passed;

  assign device_miss = s3_valid && (s3_kind == PIPE_REQUEST) && !s3_fill &&
      (((s3_op == OP_DEV_RD) && !s3_hit) ||
       ((s3_op == OP_DEV_WR) && (!s3_hit || (s3_hit_state == MESI_S))));
  assign under_fence = fence_before && (s3_page == fence_page_before);
  assign passed = done || !wait_now || trk_alloc_valid || claim_valid || data_read ||
      data_write || rd_rsp || wr_rsp;

  // A device miss, or a device write to a shared line, of a fenced page waits
  fenced_device_miss_waits :
  assert property (@(posedge clk) disable iff (!rst_n) device_miss && under_fence |-> !passed)
  else $error("%m: device op %0d to fenced page %h passed", s3_op, fence_page_before);

  // Only host requests come back from the park array with a failed flip
  failed_park_is_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      s0_valid && s0_park_failed |-> is_host_access_op(s0_op))
  else $error("%m: op %0d enters with a failed flip", s0_op);

endmodule

bind akm_bank_pipe akm_bank_fence_sva u_akm_bank_fence_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fence_valid(fence_valid),
    .fence_page(fence_page),
    .s0_valid(s0.valid),
    .s0_park_failed(s0.park_failed),
    .s0_op(s0.ctl.op),
    .s3_valid(s3.valid),
    .s3_kind(s3.kind),
    .s3_fill(s3.fill),
    .s3_op(s3.ctl.op),
    .s3_page(page_of(s3.ctl.line)),
    .s3_hit(s3_lookup.hit),
    .s3_hit_state(s3_tag_base.way[s3_lookup.hit_way].state),
    .done(decision.done),
    .wait_now(decision.wait_now),
    .trk_alloc_valid(decision.trk_alloc_valid),
    .claim_valid(decision.claim.valid),
    .data_read(decision.action.data_read),
    .data_write(decision.action.data_write),
    .rd_rsp(decision.action.rd_rsp),
    .wr_rsp(decision.action.wr_rsp)
);
