// Page, tenant and tier of every lane access that goes to memory, for the
// hotness tracker
interface akm_hot_report_if;
  import akm_pkg::*;

  logic valid;
  logic [PAGE_W-1:0] page;
  logic [TENANT_W-1:0] tenant;
  logic in_hbm;

  modport lane(output valid, output page, output tenant, output in_hbm);
  modport tracker(input valid, input page, input tenant, input in_hbm);
endinterface
