// Bank events for control: per-tenant hit and miss, probe completion, init
interface akm_bank_stat_if;
  import akm_pkg::*;

  logic hit;
  logic miss;
  logic [TENANT_W-1:0] tenant;
  logic probe_done;
  logic init_done;

  modport bank(output hit, output miss, output tenant, output probe_done, output init_done);
  modport ctrl(input hit, input miss, input tenant, input probe_done, input init_done);
endinterface
