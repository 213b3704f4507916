// Remap invalidation and table writes from the migration engine
interface akm_shootdown_if;
  import akm_pkg::*;

  // Table write, acknowledged once its B has returned
  logic write_valid;
  logic write_ready;
  logic [PAGE_W-1:0] write_page;
  akm_remap_entry_t write_entry;
  logic write_done;
  logic write_err;

  // Shootdown takes effect in the cycle it is accepted
  logic shoot_valid;
  logic shoot_ready;
  logic [PAGE_W-1:0] shoot_page;

  modport mig(
      output write_valid,
      output write_page,
      output write_entry,
      input write_ready,
      input write_done,
      input write_err,
      output shoot_valid,
      output shoot_page,
      input shoot_ready
  );
  modport remap(
      input write_valid,
      input write_page,
      input write_entry,
      output write_ready,
      output write_done,
      output write_err,
      input shoot_valid,
      input shoot_page,
      output shoot_ready
  );
endinterface
