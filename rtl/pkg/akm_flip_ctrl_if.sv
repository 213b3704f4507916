// Control and migration engine: software flips, and the line probes that
// drain a page for a flip
interface akm_flip_ctrl_if;
  import akm_pkg::*;

  // FLIP_CMD, held until taken; done pulses when that flip has ended
  logic cmd_valid;
  logic cmd_ready;
  logic [PAGE_W-1:0] cmd_page;
  logic cmd_to_device;
  logic [TENANT_W-1:0] cmd_tenant;
  logic cmd_done;
  logic cmd_err;

  // Probe every line of a page with OP_PRB_FLIP_DEV or OP_PRB_FLIP_HOST;
  // drain_done pulses once every one of those probes has retired
  logic drain_valid;
  logic drain_ready;
  logic [PAGE_W-1:0] drain_page;
  logic drain_to_device;
  logic drain_done;

  modport ctrl(
      output cmd_valid,
      output cmd_page,
      output cmd_to_device,
      output cmd_tenant,
      input cmd_ready,
      input cmd_done,
      input cmd_err,
      input drain_valid,
      input drain_page,
      input drain_to_device,
      output drain_ready,
      output drain_done
  );
  modport mig(
      input cmd_valid,
      input cmd_page,
      input cmd_to_device,
      input cmd_tenant,
      output cmd_ready,
      output cmd_done,
      output cmd_err,
      output drain_valid,
      output drain_page,
      output drain_to_device,
      input drain_ready,
      input drain_done
  );
endinterface
