// Remap unit and frame allocator: the table write and the rebuild's remap
// reads, which reach the same table lines from two memory sources
interface akm_remap_order_if;

  // A table write is held or waits for its B
  logic write_pending;

  // The rebuild has a remap read without its answer
  logic reads_out;

  modport remap(output write_pending, input reads_out);
  modport frame(input write_pending, output reads_out);
endinterface
