// In-flight page lookups of the lanes.
// Every lane's lookup is compared against the page of every visible slot and
// answered from that slot's bitmaps as they stand in the lookup cycle. The
// answer is registered, and the writes that hit are reported back to their
// slot in the lookup cycle so that its bitmaps include them from the next.
module akm_mig_lookup
  import akm_pkg::*;
#(
    parameter  int unsigned SLOTS  = MIG_FLIP_SLOT,
    parameter  int unsigned LINES  = LINES_PER_PAGE,
    parameter  int unsigned LANES  = NUM_BANKS,
    localparam int unsigned LINE_W = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,

    input logic [LANES-1:0]             lookup_valid,
    input logic [LANES-1:0][PAGE_W-1:0] lookup_page,
    input logic [LANES-1:0][LINE_W-1:0] lookup_line,
    input logic [LANES-1:0]             lookup_write,

    input logic             [SLOTS-1:0]             slot_visible,
    input logic             [SLOTS-1:0][PAGE_W-1:0] slot_page,
    input logic             [SLOTS-1:0][ LINES-1:0] slot_copied,
    input logic             [SLOTS-1:0][ LINES-1:0] slot_copy_busy,
    input akm_remap_entry_t [SLOTS-1:0]             slot_dest,

    output logic             [LANES-1:0]                 hit,
    output logic             [LANES-1:0][MIG_SLOT_W-1:0] slot,
    output logic             [LANES-1:0]                 read_dest,
    output logic             [LANES-1:0]                 write_both,
    output logic             [LANES-1:0]                 write_wait,
    output akm_remap_entry_t [LANES-1:0]                 dest,

    output logic [SLOTS-1:0][LANES-1:0] write_seen,
    output logic [SLOTS-1:0][LANES-1:0] write_proceed,
    output logic [SLOTS-1:0][LANES-1:0] write_park
);

  logic [LANES-1:0][SLOTS-1:0] match;
  logic [LANES-1:0][SLOTS-1:0] line_copied;
  logic [LANES-1:0][SLOTS-1:0] line_busy;
  logic [SLOTS-1:0] all_copied;

  logic [LANES-1:0] hit_next;
  logic [LANES-1:0][MIG_SLOT_W-1:0] slot_next;
  logic [LANES-1:0] copied_next;
  logic [LANES-1:0] busy_next;
  logic [LANES-1:0] all_next;
  akm_remap_entry_t [LANES-1:0] dest_next;

  always_comb begin
    for (int index = 0; index < int'(SLOTS); index++) begin
      all_copied[index] = &slot_copied[index];
    end
  end

  // Page compare and line state per lane and slot
  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int index = 0; index < int'(SLOTS); index++) begin
        match[lane][index] = lookup_valid[lane] && slot_visible[index] &&
            (lookup_page[lane] == slot_page[index]);
        line_copied[lane][index] = slot_copied[index][lookup_line[lane]];
        line_busy[lane][index] = slot_copy_busy[index][lookup_line[lane]];
      end
    end
  end

  // Slots hold different pages, so at most one matches
  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      hit_next[lane] = |match[lane];
      slot_next[lane] = '0;
      copied_next[lane] = 1'b0;
      busy_next[lane] = 1'b0;
      all_next[lane] = 1'b0;
      dest_next[lane] = '0;
      for (int index = 0; index < int'(SLOTS); index++) begin
        if (match[lane][index]) begin
          slot_next[lane]   = MIG_SLOT_W'(index);
          copied_next[lane] = line_copied[lane][index];
          busy_next[lane]   = line_busy[lane][index];
          all_next[lane]    = all_copied[index];
          dest_next[lane]   = slot_dest[index];
        end
      end
    end
  end

  // Writes that hit, reported to their slot
  always_comb begin
    for (int index = 0; index < int'(SLOTS); index++) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        write_seen[index][lane] = match[lane][index] && lookup_write[lane];
        write_proceed[index][lane] = write_seen[index][lane] && !line_busy[lane][index] &&
            !all_copied[index];
        write_park[index][lane] = write_seen[index][lane] && line_busy[lane][index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit <= '0;
      slot <= '0;
      read_dest <= '0;
      write_both <= '0;
      write_wait <= '0;
      dest <= '0;
    end else begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        hit[lane] <= hit_next[lane];
        slot[lane] <= slot_next[lane];
        read_dest[lane] <= hit_next[lane] && !lookup_write[lane] && copied_next[lane];
        write_wait[lane] <= hit_next[lane] && lookup_write[lane] && (busy_next[lane] ||
            all_next[lane]);
        write_both[lane] <= hit_next[lane] && lookup_write[lane] && !busy_next[lane] &&
            !all_next[lane] && copied_next[lane];
        dest[lane] <= dest_next[lane];
      end
    end
  end

endmodule
