// The miss queue as the lane drives it: alloc_valid comes from the lane's translate
// register, which loads only while the lane's own running flag is set, and
// the lane reads alloc_ready only together with alloc_valid
module akm_lane_miss_seen
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic          alloc_valid,
    output logic          alloc_accept,
    output logic          alloc_share_full,
    input  akm_lane_req_t alloc_req,

    output logic [NUM_TENANTS-1:0] busy,

    output logic             replay_valid,
    input  logic             replay_take,
    output akm_lane_req_t    replay_req,
    output logic             replay_err,
    output akm_remap_entry_t replay_entry,

    output logic                            install_valid,
    output logic             [  PAGE_W-1:0] install_page,
    output logic             [TENANT_W-1:0] install_tenant,
    output akm_remap_entry_t                install_entry,

    output logic              remap_req_valid,
    input  logic              remap_req_ready,
    output akm_remap_req_t    remap_req,
    input  logic              remap_rsp_valid,
    input  akm_remap_rsp_t    remap_rsp,
    input  logic              shoot_valid,
    input  logic [PAGE_W-1:0] shoot_page
);

  logic lane_running;
  logic alloc_valid_lane;
  logic alloc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_running <= 1'b0;
    end else begin
      lane_running <= 1'b1;
    end
  end

  assign alloc_valid_lane = alloc_valid && lane_running;

  akm_lane_miss_flat u_flat (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid_lane),
      .alloc_ready(alloc_ready),
      .alloc_share_full(alloc_share_full),
      .alloc_req(alloc_req),
      .busy(busy),
      .replay_valid(replay_valid),
      .replay_take(replay_take),
      .replay_req(replay_req),
      .replay_err(replay_err),
      .replay_entry(replay_entry),
      .install_valid(install_valid),
      .install_page(install_page),
      .install_tenant(install_tenant),
      .install_entry(install_entry),
      .remap_req_valid(remap_req_valid),
      .remap_req_ready(remap_req_ready),
      .remap_req(remap_req),
      .remap_rsp_valid(remap_rsp_valid),
      .remap_rsp(remap_rsp),
      .shoot_valid(shoot_valid),
      .shoot_page(shoot_page)
  );

  assign alloc_accept = alloc_valid_lane && alloc_ready;

endmodule
