// Checker bound to the pending requests of every lane
module akm_lane_miss_chk
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input akm_lookup_state_e [ LANE_LOOKUPS-1:0]                  lookup_state,
    input logic              [ LANE_LOOKUPS-1:0][     PAGE_W-1:0] lookup_page,
    input logic              [ LANE_LOOKUPS-1:0][LANE_REFS_W-1:0] refs_next,
    input logic              [ LANE_LOOKUPS-1:0][   TENANT_W-1:0] lookup_tenant,
    input logic              [ LANE_PENDING-1:0]                  pending_valid,
    input logic              [ LANE_PENDING-1:0][   TENANT_W-1:0] pending_tenant,
    input logic                                                   answer_fire,
    input logic              [LANE_LOOKUP_W-1:0]                  answer_index,
    input logic              [  REMAP_TAG_W-1:0]                  answer_tag,
    input logic                                                   replay_valid,
    input logic                                                   replay_take,
    input logic                                                   remap_req_valid,
    input logic                                                   remap_req_ready,
    input akm_remap_req_t                                         remap_req,
    input logic              [  NUM_TENANTS-1:0]                  busy
);

  // One lookup per page
  for (genvar first = 0; first < LANE_LOOKUPS; first++) begin : g_first
    for (genvar second = first + 1; second < LANE_LOOKUPS; second++) begin : g_second
      lookup_pages_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          (lookup_state[first] != LOOKUP_IDLE) && (lookup_state[second] != LOOKUP_IDLE)
          |-> lookup_page[first] != lookup_page[second])
      else $error("%m: lookups %0d and %0d share page %h", first, second, lookup_page[first]);
    end

    // A lookup closes only once answered
    close_when_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        (lookup_state[first] != LOOKUP_IDLE) && (refs_next[first] == '0)
        |-> lookup_state[first] == LOOKUP_DONE)
    else $error("%m: lookup %0d closed before its answer", first);
  end

  // Tenant shares
  for (genvar tenant = 0; tenant < NUM_TENANTS; tenant++) begin : g_tenant
    logic [LANE_SHARE_W-1:0] pending_held;
    logic [LANE_SHARE_W-1:0] lookups_held;

    always_comb begin
      pending_held = '0;
      lookups_held = '0;
      for (int index = 0; index < LANE_PENDING; index++) begin
        pending_held = pending_held
            + LANE_SHARE_W'(pending_valid[index] && (pending_tenant[index] == TENANT_W'(tenant)));
      end
      for (int index = 0; index < LANE_LOOKUPS; index++) begin
        lookups_held = lookups_held + LANE_SHARE_W'((lookup_state[index] != LOOKUP_IDLE)
            && (lookup_tenant[index] == TENANT_W'(tenant)));
      end
    end

    pending_within_share :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending_held <= LANE_SHARE_W'(LANE_TENANT_PENDING))
    else $error("%m: tenant %0d holds %0d pending requests", tenant, pending_held);

    lookups_within_share :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookups_held <= LANE_SHARE_W'(LANE_TENANT_LOOKUPS))
    else $error("%m: tenant %0d holds %0d lookups", tenant, lookups_held);

    // Busy shows the shares as they stand
    busy_from_shares :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy[tenant] == ((pending_held == LANE_SHARE_W'(LANE_TENANT_PENDING))
            || (lookups_held == LANE_SHARE_W'(LANE_TENANT_LOOKUPS))))
    else $error("%m: busy of tenant %0d does not match its shares", tenant);
  end

  answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_fire |-> (answer_tag < REMAP_TAG_W'(LANE_LOOKUPS))
          && (lookup_state[answer_index] == LOOKUP_WAIT))
  else $error("%m: remap answer for tag %0d not waited on", answer_tag);

  replay_taken_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) replay_take |-> replay_valid)
  else $error("%m: replay taken while not valid");

  akm_handshake_chk #(
      .WIDTH($bits(akm_remap_req_t))
  ) u_remap_req_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(remap_req_valid),
      .ready(remap_req_ready),
      .payload(remap_req)
  );

endmodule

bind akm_lane_miss akm_lane_miss_chk u_akm_lane_miss_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_state(lookup_state),
    .lookup_page(lookup_page),
    .refs_next(refs_next),
    .lookup_tenant(lookup_tenant),
    .pending_valid(pending_valid),
    .pending_tenant(pending_tenant),
    .answer_fire(answer_fire),
    .answer_index(answer_index),
    .answer_tag(remap.rsp.tag),
    .replay_valid(replay_valid),
    .replay_take(replay_take),
    .remap_req_valid(remap.req_valid),
    .remap_req_ready(remap.req_ready),
    .remap_req(remap.req),
    .busy(busy)
);
