// Lane and migration engine: in-flight page lookup, lane write completions,
// wake-ups for waiting writes and the access epoch
interface akm_mig_lookup_if;
  import akm_pkg::*;

  // Lookup in the cycle a request enters the route stage; the answer comes
  // one cycle later and describes the table as it stood in the lookup cycle
  logic valid;
  logic [PAGE_W-1:0] page;
  logic [LINE_IN_PAGE_W-1:0] line_in_page;
  logic write;

  logic hit;
  logic [MIG_SLOT_W-1:0] slot;
  logic read_dest;
  logic write_both;
  logic write_wait;
  akm_remap_entry_t dest;

  // A write that hit a slot (and did not wait) has all of its B responses
  logic wdone_valid;
  logic [MIG_SLOT_W-1:0] wdone_slot;
  logic [LINE_IN_PAGE_W-1:0] wdone_line_in_page;

  // Waiting writes go back through translation after a wake pulse
  logic wake;

  // Every access leaving the route stage is coloured with the current epoch;
  // busy[e] is high while any access of colour e has no memory answer yet
  logic epoch;
  logic [1:0] epoch_busy;

  modport lane(
      output valid,
      output page,
      output line_in_page,
      output write,
      input hit,
      input slot,
      input read_dest,
      input write_both,
      input write_wait,
      input dest,
      output wdone_valid,
      output wdone_slot,
      output wdone_line_in_page,
      input wake,
      input epoch,
      output epoch_busy
  );
  modport mig(
      input valid,
      input page,
      input line_in_page,
      input write,
      output hit,
      output slot,
      output read_dest,
      output write_both,
      output write_wait,
      output dest,
      input wdone_valid,
      input wdone_slot,
      input wdone_line_in_page,
      output wake,
      output epoch,
      input epoch_busy
  );
endinterface
