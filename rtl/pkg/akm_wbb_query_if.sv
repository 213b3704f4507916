// Migration engine asks a bank whether its write-back buffer holds a line
interface akm_wbb_query_if;
  import akm_pkg::*;

  // busy answers one cycle after the query, for the entries held in the
  // query cycle
  logic valid;
  logic [LINE_ADDR_W-1:0] line;
  logic busy;

  modport mig(output valid, output line, input busy);
  modport bank(input valid, input line, output busy);
endinterface
