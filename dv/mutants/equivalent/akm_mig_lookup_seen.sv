// The in-flight lookup as a lane uses it: the slot number counts only with a hit
module akm_mig_lookup_seen
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_BANKS-1:0]                lookup_valid,
    input logic [NUM_BANKS-1:0][PAGE_W-1:0]    lookup_page,
    input logic [NUM_BANKS-1:0][LINE_IN_PAGE_W-1:0] lookup_line,
    input logic [NUM_BANKS-1:0]                lookup_write,

    input logic             [MIG_FLIP_SLOT-1:0]             slot_visible,
    input logic             [MIG_FLIP_SLOT-1:0][PAGE_W-1:0] slot_page,
    input logic             [MIG_FLIP_SLOT-1:0][LINES_PER_PAGE-1:0] slot_copied,
    input logic             [MIG_FLIP_SLOT-1:0][LINES_PER_PAGE-1:0] slot_copy_busy,
    input akm_remap_entry_t [MIG_FLIP_SLOT-1:0]             slot_dest,

    output logic             [NUM_BANKS-1:0][MIG_SLOT_W:0] hit_slot,
    output logic             [NUM_BANKS-1:0]               read_dest,
    output logic             [NUM_BANKS-1:0]               write_both,
    output logic             [NUM_BANKS-1:0]               write_wait,
    output akm_remap_entry_t [NUM_BANKS-1:0]               dest,

    output logic [MIG_FLIP_SLOT-1:0][NUM_BANKS-1:0] write_seen,
    output logic [MIG_FLIP_SLOT-1:0][NUM_BANKS-1:0] write_proceed,
    output logic [MIG_FLIP_SLOT-1:0][NUM_BANKS-1:0] write_park
);

  logic [NUM_BANKS-1:0] hit;
  logic [NUM_BANKS-1:0][MIG_SLOT_W-1:0] slot;

  akm_mig_lookup u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_valid(lookup_valid),
      .lookup_page(lookup_page),
      .lookup_line(lookup_line),
      .lookup_write(lookup_write),
      .slot_visible(slot_visible),
      .slot_page(slot_page),
      .slot_copied(slot_copied),
      .slot_copy_busy(slot_copy_busy),
      .slot_dest(slot_dest),
      .hit(hit),
      .slot(slot),
      .read_dest(read_dest),
      .write_both(write_both),
      .write_wait(write_wait),
      .dest(dest),
      .write_seen(write_seen),
      .write_proceed(write_proceed),
      .write_park(write_park)
  );

  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_lane
    assign hit_slot[lane] = hit[lane] ? {1'b1, slot[lane]} : '0;
  end

endmodule
