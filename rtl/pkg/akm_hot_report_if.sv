// Page and tenant of every lane access, for the hotness tracker
interface akm_hot_report_if;
  import akm_pkg::*;

  logic valid;
  logic [PAGE_W-1:0] page;
  logic [TENANT_W-1:0] tenant;

  modport lane(output valid, output page, output tenant);
  modport tracker(input valid, input page, input tenant);
endinterface
