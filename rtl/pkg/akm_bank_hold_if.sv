// Per-tenant hold from a bank to the crossbar's arbiter for that bank
interface akm_bank_hold_if;
  import akm_pkg::*;

  logic [NUM_TENANTS-1:0] hold;

  // No room for a request other than a probe
  logic probe_only;

  modport bank(output hold, output probe_only);
  modport xbar(input hold, input probe_only);
endinterface
