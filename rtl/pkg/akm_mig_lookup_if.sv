// Lane lookup of the pages in flight; the answer comes one cycle after the request
interface akm_mig_lookup_if;
  import akm_pkg::*;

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
      input dest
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
      output dest
  );
endinterface
