// Checker bound to the migration lookup: answers follow the line bitmaps
module akm_mig_lookup_chk
  import akm_pkg::*;
#(
    parameter  int unsigned SLOTS  = MIG_FLIP_SLOT,
    parameter  int unsigned LINES  = LINES_PER_PAGE,
    parameter  int unsigned LANES  = NUM_BANKS,
    localparam int unsigned LINE_W = $clog2(LINES)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [LANES-1:0]             lookup_valid,
    input logic [LANES-1:0][PAGE_W-1:0] lookup_page,
    input logic [LANES-1:0][LINE_W-1:0] lookup_line,
    input logic [LANES-1:0]             lookup_write,
    input logic [SLOTS-1:0]             slot_visible,
    input logic [SLOTS-1:0][PAGE_W-1:0] slot_page,
    input logic [SLOTS-1:0][ LINES-1:0] slot_copied,
    input logic [SLOTS-1:0][ LINES-1:0] slot_copy_busy,
    input logic [LANES-1:0]             hit,
    input logic [LANES-1:0]             read_dest,
    input logic [LANES-1:0]             write_both,
    input logic [LANES-1:0]             write_wait
);

  // Line state seen by each lane's lookup, one cycle later
  logic [LANES-1:0] seen_hit;
  logic [LANES-1:0] seen_write;
  logic [LANES-1:0] seen_copied;
  logic [LANES-1:0] seen_busy;
  logic [LANES-1:0] seen_all;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      seen_hit[lane] <= 1'b0;
      seen_write[lane] <= lookup_write[lane];
      seen_copied[lane] <= 1'b0;
      seen_busy[lane] <= 1'b0;
      seen_all[lane] <= 1'b0;
      for (int index = 0; index < int'(SLOTS); index++) begin
        if (lookup_valid[lane] && slot_visible[index] &&
            (lookup_page[lane] == slot_page[index])) begin
          seen_hit[lane] <= 1'b1;
          seen_copied[lane] <= slot_copied[index][lookup_line[lane]];
          seen_busy[lane] <= slot_copy_busy[index][lookup_line[lane]];
          seen_all[lane] <= &slot_copied[index];
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    hit_matches :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 hit[lane] == seen_hit[lane])
    else $error("%m: lane %0d hit differs from the table", lane);

    // A read goes to the destination only when its line is copied
    read_dest_copied :
    assert property (@(posedge clk) disable iff (!rst_n) read_dest[lane] |-> seen_copied[lane])
    else $error("%m: lane %0d read routed to an uncopied destination line", lane);

    // A write that hit waits, goes to both once copied, or goes to the
    // source while its line is neither copied nor being copied
    write_both_copied :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_both[lane] |-> seen_copied[lane] && !seen_busy[lane] && !seen_all[lane])
    else $error("%m: lane %0d write to both for an uncopied line", lane);

    write_source_uncopied :
    assert property (@(posedge clk) disable iff (!rst_n)
        hit[lane] && seen_write[lane] && !write_wait[lane] && !write_both[lane]
        |-> !seen_copied[lane] && !seen_busy[lane])
    else $error("%m: lane %0d write to the source only for a copied or busy line", lane);

    write_wait_reason :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_wait[lane] |-> seen_write[lane] && (seen_busy[lane] || seen_all[lane]))
    else $error("%m: lane %0d write waits without a reason", lane);
  end

  // Slots never show one page twice
  for (genvar first = 0; first < SLOTS; first++) begin : g_first
    for (genvar second = first + 1; second < SLOTS; second++) begin : g_second
      visible_pages_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_visible[first] && slot_visible[second] |-> slot_page[first] != slot_page[second])
      else $error("%m: slots %0d and %0d show one page", first, second);
    end
  end

endmodule

bind akm_mig_lookup akm_mig_lookup_chk #(
    .SLOTS(SLOTS),
    .LINES(LINES),
    .LANES(LANES)
) u_akm_mig_lookup_chk (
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
    .hit(hit),
    .read_dest(read_dest),
    .write_both(write_both),
    .write_wait(write_wait)
);
