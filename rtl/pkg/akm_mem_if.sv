// One source into the memory ports; the request names its port
interface akm_mem_if;
  import akm_pkg::*;

  logic req_valid;
  logic req_ready;
  akm_mem_req_t req;

  // Never refused: the source reserved room for it when it issued
  logic rsp_valid;
  akm_mem_rsp_t rsp;

  modport src(output req_valid, output req, input req_ready, input rsp_valid, input rsp);
  modport port(input req_valid, input req, output req_ready, output rsp_valid, output rsp);
endinterface
