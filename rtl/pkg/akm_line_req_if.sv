// Line request channel into the crossbar and the banks
interface akm_line_req_if;
  import akm_pkg::*;

  logic valid;
  logic ready;
  akm_line_req_t req;

  modport src(output valid, output req, input ready);
  modport dst(input valid, input req, output ready);
  modport mon(input valid, input req, input ready);
endinterface
