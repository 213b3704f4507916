// Promotion candidates from the hotness tracker: the head of every tenant's
// share of the candidate queue, and the pages the migration engine gave up on
interface akm_candidate_if;
  import akm_pkg::*;

  logic [NUM_TENANTS-1:0] head_valid;
  logic [NUM_TENANTS-1:0][PAGE_W-1:0] head_page;

  // The head of one tenant leaves the queue, started or dropped
  logic pop_valid;
  logic [TENANT_W-1:0] pop_tenant;

  // A popped candidate was dropped and its page stays in DDR5
  logic drop_valid;
  logic [TENANT_W-1:0] drop_tenant;
  logic [PAGE_W-1:0] drop_page;

  modport tracker(
      output head_valid,
      output head_page,
      input pop_valid,
      input pop_tenant,
      input drop_valid,
      input drop_tenant,
      input drop_page
  );
  modport mig(
      input head_valid,
      input head_page,
      output pop_valid,
      output pop_tenant,
      output drop_valid,
      output drop_tenant,
      output drop_page
  );
endinterface
