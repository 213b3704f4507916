// Migration engine and frame allocator: frame grants and returns, CLOCK-hand
// demotions, and the per-tenant state that each side needs from the other
interface akm_frame_if;
  import akm_pkg::*;

  // A take for tenant t is granted when avail[t] is high in the take cycle
  logic [NUM_TENANTS-1:0] avail;

  // Take a frame and write its frame-table entry; done after the entry's B
  logic take_valid;
  logic [TENANT_W-1:0] take_tenant;
  logic [PAGE_W-1:0] take_page;
  logic take_done;
  logic take_err;
  logic [FRAME_W-1:0] take_frame;

  // Return a frame once nothing routed to it is still in flight
  logic free_valid;
  logic free_ready;
  logic [FRAME_W-1:0] free_frame;
  logic [TENANT_W-1:0] free_tenant;

  // Demotion chosen by the CLOCK hand
  logic demote_valid;
  logic demote_ready;
  logic [FRAME_W-1:0] demote_frame;
  logic [PAGE_W-1:0] demote_page;
  logic [TENANT_W-1:0] demote_tenant;

  // Tenants whose head candidate waits only for a frame, tenants whose
  // migration bucket holds a whole page, and candidates the hand gave up on
  logic [NUM_TENANTS-1:0] quota_wait;
  logic [NUM_TENANTS-1:0] tokens_ok;
  logic [NUM_TENANTS-1:0] quota_drop;

  modport mig(
      input avail,
      output take_valid,
      output take_tenant,
      output take_page,
      input take_done,
      input take_err,
      input take_frame,
      output free_valid,
      input free_ready,
      output free_frame,
      output free_tenant,
      input demote_valid,
      output demote_ready,
      input demote_frame,
      input demote_page,
      input demote_tenant,
      output quota_wait,
      output tokens_ok,
      input quota_drop
  );
  modport alloc(
      output avail,
      input take_valid,
      input take_tenant,
      input take_page,
      output take_done,
      output take_err,
      output take_frame,
      input free_valid,
      output free_ready,
      input free_frame,
      input free_tenant,
      output demote_valid,
      input demote_ready,
      output demote_frame,
      output demote_page,
      output demote_tenant,
      input quota_wait,
      input tokens_ok,
      output quota_drop
  );
endinterface
