// Checker bound to every lane translation buffer
module akm_lane_tlb_chk
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [TLB_ENTRIES-1:0]               lookup_match,
    input logic                                 install_valid,
    input logic [     PAGE_W-1:0]               install_page,
    input logic [TLB_ENTRIES-1:0]               entry_valid,
    input logic [TLB_ENTRIES-1:0][  PAGE_W-1:0] entry_page,
    input logic [   TENANT_W-1:0]               install_tenant,
    input logic [TLB_ENTRIES-1:0][TENANT_W-1:0] entry_tenant,
    input logic [      TLB_W-1:0]               evict_pointer,
    input logic [      TLB_W-1:0]               install_index
);

  logic install_present;
  logic [TLB_W:0] own_count;
  logic own_upper_found;
  logic [TLB_W-1:0] own_upper_index;
  logic [TLB_W-1:0] own_lower_index;
  logic [TLB_W-1:0] own_expected;

  always_comb begin
    install_present = 1'b0;
    for (int index = 0; index < TLB_ENTRIES; index++) begin
      if (entry_valid[index] && (entry_page[index] == install_page)) begin
        install_present = 1'b1;
      end
    end
  end

  // The buffer looks for one tenant at its share only
  if (2 * TLB_TENANT_ENTRIES <= TLB_ENTRIES) begin : gen_share_over_half
    $error(
        "TLB_TENANT_ENTRIES %0d is not over half of TLB_ENTRIES %0d",
        TLB_TENANT_ENTRIES,
        TLB_ENTRIES
    );
  end

  // Share rule restated over the installing tenant
  always_comb begin
    own_count = '0;
    own_upper_found = 1'b0;
    own_upper_index = '0;
    own_lower_index = '0;
    for (int index = TLB_ENTRIES - 1; index >= 0; index--) begin
      if (entry_valid[index] && (entry_tenant[index] == install_tenant)) begin
        own_count = own_count + 1'b1;
        own_lower_index = TLB_W'(index);
        if (TLB_W'(index) >= evict_pointer) begin
          own_upper_found = 1'b1;
          own_upper_index = TLB_W'(index);
        end
      end
    end
    own_expected = own_upper_found ? own_upper_index : own_lower_index;
  end

  // A page sits in one entry at most
  one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_match))
  else $error("%m: page found in several entries %b", lookup_match);

  install_new_page :
  assert property (@(posedge clk) disable iff (!rst_n) install_valid |-> !install_present)
  else $error("%m: install of page %h already present", install_page);

  install_own_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && (&entry_valid) && (own_count >= (TLB_W + 1)'(TLB_TENANT_ENTRIES))
      |-> install_index == own_expected)
  else
    $error(
        "%m: tenant %0d at its share installs into %0d, not %0d",
        install_tenant,
        install_index,
        own_expected
    );

  install_pointer_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && (&entry_valid) && (own_count < (TLB_W + 1)'(TLB_TENANT_ENTRIES))
      |-> install_index == evict_pointer)
  else
    $error(
        "%m: tenant %0d below its share installs into %0d, not %0d",
        install_tenant,
        install_index,
        evict_pointer
    );

endmodule

bind akm_lane_tlb akm_lane_tlb_chk u_akm_lane_tlb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_match(lookup_match),
    .install_valid(install_valid),
    .install_page(install_page),
    .entry_valid(entry_valid),
    .entry_page(entry_page),
    .install_tenant(install_tenant),
    .entry_tenant(entry_tenant),
    .evict_pointer(evict_pointer),
    .install_index(install_index)
);
