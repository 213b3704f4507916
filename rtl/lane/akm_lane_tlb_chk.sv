// Checker bound to every lane translation buffer
module akm_lane_tlb_chk
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic [TLB_ENTRIES-1:0]             lookup_match,
    input logic                               install_valid,
    input logic [     PAGE_W-1:0]             install_page,
    input logic [TLB_ENTRIES-1:0]             entry_valid,
    input logic [TLB_ENTRIES-1:0][PAGE_W-1:0] entry_page
);

  logic install_present;

  always_comb begin
    install_present = 1'b0;
    for (int index = 0; index < TLB_ENTRIES; index++) begin
      if (entry_valid[index] && (entry_page[index] == install_page)) begin
        install_present = 1'b1;
      end
    end
  end

  // A page sits in one entry at most
  one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_match))
  else $error("%m: page found in several entries %b", lookup_match);

  install_new_page :
  assert property (@(posedge clk) disable iff (!rst_n) install_valid |-> !install_present)
  else $error("%m: install of page %h already present", install_page);

endmodule

bind akm_lane_tlb akm_lane_tlb_chk u_akm_lane_tlb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_match(lookup_match),
    .install_valid(install_valid),
    .install_page(install_page),
    .entry_valid(entry_valid),
    .entry_page(entry_page)
);
