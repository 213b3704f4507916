// Checker bound to the CLOCK hand
module akm_frame_hand_chk
  import akm_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        demote_valid,
    input logic                                        demote_ready,
    input logic [      FRAME_W-1:0]                    demote_frame,
    input logic [       PAGE_W-1:0]                    demote_page,
    input logic [     TENANT_W-1:0]                    demote_tenant,
    input logic [  NUM_TENANTS-1:0]                    quota_wait,
    input logic                                        demote_enable,
    input logic                                        offer_quota,
    input logic [  NUM_TENANTS-1:0]                    quota_drop,
    input logic                                        active,
    input logic                                        quota_mode,
    input logic [     TENANT_W-1:0]                    quota_tenant,
    input logic [  NUM_TENANTS-1:0]                    waiting_free,
    input logic                                        take_victim,
    input logic [     TENANT_W-1:0]                    victim_tenant,
    input logic [  NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] held,
    input logic [  NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] frame_min,
    input logic [      FRAME_W-1:0]                    frame_first,
    input logic [FRAME_COUNT_W-1:0]                    frame_count
);

  // The offer is held until taken, except that a quota offer is withdrawn
  // once its tenant stops waiting or demotion is disabled
  logic reason_gone;

  assign reason_gone = offer_quota && (!quota_wait[demote_tenant] || !demote_enable);

  demote_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(demote_valid))
  else $error("%m: demote_valid is X");

  demote_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      demote_valid && !demote_ready && !reason_gone |=> demote_valid)
  else $error("%m: demotion offer dropped before it was taken");

  demote_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
      demote_valid && !demote_ready && reason_gone |=> !demote_valid)
  else $error("%m: quota offer of tenant %0d kept after its reason went", $past(demote_tenant));

  demote_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      demote_valid && !demote_ready |=> !demote_valid || $stable(
      {demote_frame, demote_page, demote_tenant}
  ))
  else $error("%m: demotion offer changed while it waited");

  // Victims are usable frames of tenants above their minimum
  victim_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      demote_valid |-> (demote_frame >= frame_first)
          && ((FRAME_COUNT_W + 1)'(demote_frame) < (FRAME_COUNT_W + 1)'(frame_first) + frame_count))
  else $error("%m: victim %0d outside the usable frames", demote_frame);

  // The hand decides on counts registered one cycle earlier
  logic [NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] held_q;
  logic [NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] min_q;

  always_ff @(posedge clk) begin
    held_q <= held;
    min_q  <= frame_min;
  end

  victim_above_minimum :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_victim |-> held_q[victim_tenant] > min_q[victim_tenant])
  else $error("%m: victim of tenant %0d at or below its minimum", victim_tenant);

  // A quota sweep picks its own tenant's frames and drops only for a waiting tenant
  quota_victim_tenant :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_victim && quota_mode |=> demote_tenant == $past(
      quota_tenant
  ))
  else
    $error(
        "%m: quota sweep for tenant %0d chose a frame of tenant %0d",
        $past(
            quota_tenant
        ),
        demote_tenant
    );

  // After a victim its tenant is not swept again until the victim is out of the way
  quota_sweep_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && quota_mode |-> !waiting_free[quota_tenant])
  else $error("%m: quota sweep for tenant %0d while its victim is on its way out", quota_tenant);

  drop_for_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (quota_drop & ~$past(quota_wait)) == '0)
  else $error("%m: quota_drop %h for tenants not waiting", quota_drop);

  drop_one_tenant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(quota_drop))
  else $error("%m: quota_drop for several tenants at once");

endmodule

bind akm_frame_hand akm_frame_hand_chk u_akm_frame_hand_chk (
    .clk(clk),
    .rst_n(rst_n),
    .demote_valid(demote_valid),
    .demote_ready(demote_ready),
    .demote_frame(demote_frame),
    .demote_page(demote_page),
    .demote_tenant(demote_tenant),
    .quota_wait(quota_wait),
    .demote_enable(demote_enable),
    .offer_quota(offer_quota),
    .quota_drop(quota_drop),
    .active(active),
    .quota_mode(quota_mode),
    .quota_tenant(quota_tenant),
    .waiting_free(waiting_free),
    .take_victim(take_victim),
    .victim_tenant(slot_tenant[head_slot][victim]),
    .held(held),
    .frame_min(frame_min),
    .frame_first(frame_first),
    .frame_count(frame_count)
);
