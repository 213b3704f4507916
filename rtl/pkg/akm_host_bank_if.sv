// Bank and host link agent: grants and snoops out, snoop results and GoAck in
interface akm_host_bank_if;
  import akm_pkg::*;

  logic grant_valid;
  logic grant_ready;
  akm_host_grant_t grant;

  logic snoop_valid;
  logic snoop_ready;
  akm_d2h_snp_t snoop;

  // Space for these was reserved by the bank, so they are never refused
  logic snoop_done_valid;
  akm_snoop_done_t snoop_done;
  logic goack_valid;
  logic [LINE_ADDR_W-1:0] goack_line;

  modport bank(
      output grant_valid,
      output grant,
      input grant_ready,
      output snoop_valid,
      output snoop,
      input snoop_ready,
      input snoop_done_valid,
      input snoop_done,
      input goack_valid,
      input goack_line
  );
  modport agent(
      input grant_valid,
      input grant,
      output grant_ready,
      input snoop_valid,
      input snoop,
      output snoop_ready,
      output snoop_done_valid,
      output snoop_done,
      output goack_valid,
      output goack_line
  );
endinterface
