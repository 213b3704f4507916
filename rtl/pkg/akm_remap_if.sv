// Lane lookups into the shared remap cache; answers may come back out of order
interface akm_remap_if;
  import akm_pkg::*;

  logic req_valid;
  logic req_ready;
  akm_remap_req_t req;

  logic rsp_valid;
  akm_remap_rsp_t rsp;

  // Translation buffer invalidation, applied in the cycle it is seen
  logic shoot_valid;
  logic [PAGE_W-1:0] shoot_page;

  modport lane(
      output req_valid,
      output req,
      input req_ready,
      input rsp_valid,
      input rsp,
      input shoot_valid,
      input shoot_page
  );
  modport remap(
      input req_valid,
      input req,
      output req_ready,
      output rsp_valid,
      output rsp,
      output shoot_valid,
      output shoot_page
  );
endinterface
