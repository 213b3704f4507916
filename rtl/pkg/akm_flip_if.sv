// Migration engine and one bank: the page under a bias flip, the wake at the
// flip's end, and flips to host bias that host requests ask for
interface akm_flip_if;
  import akm_pkg::*;

  // Page whose flip is running; ops decided from the next cycle on park
  logic fence_valid;
  logic [PAGE_W-1:0] fence_page;

  // One-cycle pulse in the cycle the fence drops, also for a flip that found
  // nothing to do or failed. fence_page still names the flip's page in that
  // cycle, and wake_failed and wake_to_device describe how the flip ended.
  logic wake;
  logic wake_failed;
  logic wake_to_device;

  // A host request found its page device-biased
  logic req_valid;
  logic req_ready;
  // Taken but not kept, because the tenant already has another flip pending;
  // the request asks again after the next wake
  logic req_refused;
  logic [PAGE_W-1:0] req_page;
  logic [TENANT_W-1:0] req_tenant;

  modport mig(
      output fence_valid,
      output fence_page,
      output wake,
      output wake_failed,
      output wake_to_device,
      input req_valid,
      input req_page,
      input req_tenant,
      output req_ready,
      output req_refused
  );
  modport bank(
      input fence_valid,
      input fence_page,
      input wake,
      input wake_failed,
      input wake_to_device,
      output req_valid,
      output req_page,
      output req_tenant,
      input req_ready,
      input req_refused
  );
endinterface
