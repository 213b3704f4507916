// Fault report from one source; control takes one per cycle from each source
interface akm_fault_if;
  import akm_pkg::*;

  logic valid;
  akm_fault_t fault;

  modport src(output valid, output fault);
  modport ctrl(input valid, input fault);
endinterface
