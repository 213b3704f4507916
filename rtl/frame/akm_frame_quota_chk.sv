// Checker bound to the frame allocator's counts
module akm_frame_quota_chk
  import akm_pkg::*;
  import akm_frame_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [  NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] frame_quota,
    input logic [  NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] frame_min,
    input logic                                        take,
    input logic [     TENANT_W-1:0]                    take_tenant,
    input logic                                        take_return,
    input logic [     TENANT_W-1:0]                    take_return_tenant,
    input logic                                        release_valid,
    input logic [     TENANT_W-1:0]                    release_tenant,
    input logic [  NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] held,
    input logic [FRAME_COUNT_W-1:0]                    free_frames,
    input logic                                        grant_open,
    input logic [     SETTLE_W-1:0]                    settle,
    input logic [  NUM_TENANTS-1:0]                    avail
);

  logic [FRAME_COUNT_W+4:0] unused_sum;

  always_comb begin
    unused_sum = '0;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (held[tenant] < frame_min[tenant]) begin
        unused_sum = unused_sum + (FRAME_COUNT_W + 5)'(frame_min[tenant] - held[tenant]);
      end
    end
  end

  // No tenant above its quota
  take_within_quota :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> held[take_tenant] < frame_quota[take_tenant])
  else $error("%m: tenant %0d takes a frame at quota %0d", take_tenant, frame_quota[take_tenant]);

  // Nobody takes a frame reserved for another tenant's minimum
  take_leaves_minimums :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> (held[take_tenant] < frame_min[take_tenant])
          || ((FRAME_COUNT_W + 5)'(free_frames) > unused_sum))
  else $error("%m: tenant %0d takes one of %0d reserved frames", take_tenant, unused_sum);

  // A tenant below its minimum and its quota is offered a frame whenever one
  // is on chip and the counts have settled. The offer follows a new limit
  // one cycle after it arrives, so the cycle of a limit change is not judged.
  for (genvar tenant = 0; tenant < NUM_TENANTS; tenant++) begin : g_minimum
    minimum_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_open && settle == '0 && $stable(frame_min) && $stable(frame_quota) &&
        held[tenant] < frame_min[tenant] &&
        held[tenant] < frame_quota[tenant] |-> avail[tenant])
    else
      $error(
          "%m: tenant %0d below its minimum of %0d frames is refused one", tenant, frame_min[tenant]
      );
  end

  // Counts never wrap
  return_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_return |-> held[take_return_tenant] != '0)
  else $error("%m: take returned for tenant %0d holding nothing", take_return_tenant);

  release_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !(take_return && (take_return_tenant == release_tenant))
      |-> held[release_tenant] != '0)
  else $error("%m: frame freed for tenant %0d holding nothing", release_tenant);

  free_frames_sane :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> free_frames != '0)
  else $error("%m: take with no free frame counted");

endmodule

bind akm_frame_quota akm_frame_quota_chk u_akm_frame_quota_chk (
    .clk(clk),
    .rst_n(rst_n),
    .frame_quota(frame_quota),
    .frame_min(frame_min),
    .take(take),
    .take_tenant(take_tenant),
    .take_return(take_return),
    .take_return_tenant(take_return_tenant),
    .release_valid(release_valid),
    .release_tenant(release_tenant),
    .held(held),
    .free_frames(free_frames),
    .grant_open(grant_open),
    .settle(settle),
    .avail(avail)
);
