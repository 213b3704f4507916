// Miss tracking to its lane: fills and write-backs out, data and acks back
interface akm_lane_if;
  import akm_pkg::*;

  logic req_valid;
  logic req_ready;
  akm_lane_req_t req;

  // Tenants the lane would hold in its translate stage, one cycle old
  logic [NUM_TENANTS-1:0] busy;

  // Never refused: the bank holds the MSHR or buffer entry it answers
  logic rsp_valid;
  akm_lane_rsp_t rsp;

  modport bank(
      output req_valid,
      output req,
      input req_ready,
      input busy,
      input rsp_valid,
      input rsp
  );
  modport lane(
      input req_valid,
      input req,
      output req_ready,
      output busy,
      output rsp_valid,
      output rsp
  );
endinterface
