// The lane's miss queue with its remap interface on flat ports
module akm_lane_miss_flat
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic          alloc_valid,
    output logic          alloc_ready,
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

  akm_remap_if remap ();

  assign remap_req_valid = remap.req_valid;
  assign remap_req = remap.req;
  assign remap.req_ready = remap_req_ready;
  assign remap.rsp_valid = remap_rsp_valid;
  assign remap.rsp = remap_rsp;
  assign remap.shoot_valid = shoot_valid;
  assign remap.shoot_page = shoot_page;

  akm_lane_miss u_miss (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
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
      .remap(remap.lane)
  );

endmodule
