// Checker bound to every remap cache sub-bank
module akm_remap_sub_chk
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          lookup_valid,
    input logic                                          lookup_ready,
    input logic [            PAGE_W-1:0]                 lookup_page,
    input logic                                          miss_push,
    input logic                                          miss_push_ready,
    input logic                                          install_valid,
    input logic [REMAP_SETS_PER_SUB-1:0][REMAP_WAYS-1:0] way_valid,
    input logic [       REMAP_SUB_W-1:0]                 sub_id
);

  // Lookups arrive at the right sub-bank
  lookup_in_sub :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> remap_sub_of(
      lookup_page
  ) == sub_id)
  else $error("%m: lookup of page %h in the wrong sub-bank", lookup_page);

  // Room for a miss is reserved at admission
  miss_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) miss_push |-> miss_push_ready)
  else $error("%m: miss queue refused a miss");

  // No ready before the first cycle out of reset
  ready_after_reset :
  assert property (@(posedge clk) !rst_n |=> !lookup_ready)
  else $error("%m: lookup ready right after reset");

  cover_install_evict :
  cover property (@(posedge clk) disable iff (!rst_n) install_valid && (way_valid != '0));

endmodule

bind akm_remap_sub akm_remap_sub_chk u_akm_remap_sub_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid(lookup_valid),
    .lookup_ready(lookup_ready),
    .lookup_page(lookup.page),
    .miss_push(miss_push),
    .miss_push_ready(miss_push_ready),
    .install_valid(install_valid),
    .way_valid(way_valid),
    .sub_id(SUB_ID)
);
