// Translation buffer of one lane, TLB_ENTRIES fully associative remap entries in flops.
module akm_lane_tlb
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic             [PAGE_W-1:0] lookup_page,
    output logic                          lookup_hit,
    output akm_remap_entry_t              lookup_entry,

    input logic                            install_valid,
    input logic             [  PAGE_W-1:0] install_page,
    input logic             [TENANT_W-1:0] install_tenant,
    input akm_remap_entry_t                install_entry,

    input logic              shoot_valid,
    input logic [PAGE_W-1:0] shoot_page
);

  logic [TLB_ENTRIES-1:0] entry_valid;
  logic [TLB_ENTRIES-1:0][PAGE_W-1:0] entry_page;
  akm_entry_kept_t [TLB_ENTRIES-1:0] entry_value;
  logic [TLB_ENTRIES-1:0][TENANT_W-1:0] entry_tenant;

  logic [TLB_ENTRIES-1:0] lookup_match;
  logic free_found;
  logic [TLB_W-1:0] free_index;
  logic [TLB_W-1:0] evict_pointer;
  logic [TLB_W-1:0] install_index;
  logic [TLB_ENTRIES-1:0] entry_own;
  logic [TLB_W:0] own_count;
  logic own_full;
  logic own_upper_found;
  logic [TLB_W-1:0] own_upper_index;
  logic [TLB_W-1:0] own_lower_index;
  logic [TLB_W-1:0] own_index;

  // Lookup
  always_comb begin
    lookup_hit   = 1'b0;
    lookup_entry = '0;
    for (int index = TLB_ENTRIES - 1; index >= 0; index--) begin
      lookup_match[index] = entry_valid[index] && (entry_page[index] == lookup_page);
      if (lookup_match[index]) begin
        lookup_hit   = 1'b1;
        lookup_entry = entry_full(entry_value[index]);
      end
    end
  end

  // Victim: first free entry, else round robin
  always_comb begin
    free_found = 1'b0;
    free_index = '0;
    for (int index = TLB_ENTRIES - 1; index >= 0; index--) begin
      if (!entry_valid[index]) begin
        free_found = 1'b1;
        free_index = TLB_W'(index);
      end
    end
  end

  // A tenant that already holds its share of a full buffer replaces one of
  // its own entries, the next one from the round-robin pointer, so a tenant
  // that streams over many pages cannot flush the others' entries.
  always_comb begin
    own_count = '0;
    own_upper_found = 1'b0;
    own_upper_index = '0;
    own_lower_index = '0;
    for (int index = TLB_ENTRIES - 1; index >= 0; index--) begin
      entry_own[index] = entry_valid[index] && (entry_tenant[index] == install_tenant);
      own_count = own_count + (TLB_W + 1)'(entry_own[index]);
      if (entry_own[index]) begin
        own_lower_index = TLB_W'(index);
        if (TLB_W'(index) >= evict_pointer) begin
          own_upper_found = 1'b1;
          own_upper_index = TLB_W'(index);
        end
      end
    end
  end

  assign own_full = own_count >= (TLB_W + 1)'(TLB_TENANT_ENTRIES);
  assign own_index = own_upper_found ? own_upper_index : own_lower_index;
  assign install_index = free_found ? free_index : (own_full ? own_index : evict_pointer);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evict_pointer <= '0;
    end else if (install_valid && !free_found) begin
      evict_pointer <= install_index + 1'b1;
    end
  end

  // Entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      for (int index = 0; index < TLB_ENTRIES; index++) begin
        if (shoot_valid && (entry_page[index] == shoot_page)) begin
          entry_valid[index] <= 1'b0;
        end
      end
      if (install_valid) begin
        entry_valid[install_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (install_valid) begin
      entry_page[install_index]   <= install_page;
      entry_value[install_index]  <= entry_kept(install_entry);
      entry_tenant[install_index] <= install_tenant;
    end
  end

endmodule
