// Flip fence rule of the bank pipeline, also proved in formal/fence
module akm_bank_fence_sva
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            fence_valid,
    input logic          [     PAGE_W-1:0] fence_page,
    input akm_pipe_op_t                    s0,
    input akm_pipe_op_t                    s3,
    input logic                            s3_hit,
    input akm_mesi_e                       s3_hit_state,
    input akm_decision_t                   decision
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

  assign device_miss = s3.valid && (s3.kind == PIPE_REQUEST) && !s3.fill &&
      (((s3.ctl.op == OP_DEV_RD) && !s3_hit) ||
       ((s3.ctl.op == OP_DEV_WR) && (!s3_hit || (s3_hit_state == MESI_S))));
  assign under_fence = fence_before && (page_of(s3.ctl.line) == fence_page_before);
  assign passed = decision.done || !decision.wait_now || decision.trk_alloc_valid ||
      decision.claim.valid || decision.action.data_read || decision.action.data_write ||
      decision.action.rd_rsp || decision.action.wr_rsp;

  // A device miss, or a device write to a shared line, of a fenced page waits
  fenced_device_miss_waits :
  assert property (@(posedge clk) disable iff (!rst_n) device_miss && under_fence |-> !passed)
  else $error("%m: device op %0d to fenced page %h passed", s3.ctl.op, fence_page_before);

  // Only host requests come back from the park array with a failed flip
  failed_park_is_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      s0.valid && s0.park_failed |-> is_host_access_op(s0.ctl.op))
  else $error("%m: op %0d enters with a failed flip", s0.ctl.op);

endmodule

bind akm_bank_pipe akm_bank_fence_sva u_akm_bank_fence_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fence_valid(fence_valid),
    .fence_page(fence_page),
    .s0(s0),
    .s3(s3),
    .s3_hit(s3_lookup.hit),
    .s3_hit_state(s3_tag_base.way[s3_lookup.hit_way].state),
    .decision(decision)
);
