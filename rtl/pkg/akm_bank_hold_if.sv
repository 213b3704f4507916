// Per-tenant hold from a bank to the crossbar's arbiter for that bank
interface akm_bank_hold_if;
  import akm_pkg::*;

  logic [NUM_TENANTS-1:0] hold;

  modport bank(output hold);
  modport xbar(input hold);
endinterface
