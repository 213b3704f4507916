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

  localparam int unsigned CANDIDATES = TLB_ENTRIES - TLB_TENANT_ENTRIES + 1;

  logic [TLB_ENTRIES-1:0] lookup_match;
  logic free_found;
  logic [TLB_W-1:0] free_index;
  logic [TLB_W-1:0] evict_pointer;
  logic [TLB_W-1:0] install_index;
  logic [TLB_W-1:0] evict_next;
  logic [CANDIDATES-1:0][TLB_ENTRIES-1:0] candidate_match;
  logic [CANDIDATES-1:0] candidate_heavy;
  logic heavy_found;
  logic [TENANT_W-1:0] heavy_tenant;
  logic [TLB_ENTRIES-1:0] heavy_own;
  logic heavy_upper_found;
  logic [TLB_W-1:0] heavy_upper_index;
  logic [TLB_W-1:0] heavy_lower_index;
  logic [TLB_W-1:0] heavy_index;
  logic [TLB_W-1:0] heavy_next;
  logic install_heavy;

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

  // A tenant that holds its share of a full buffer replaces its own next
  // entry from the round-robin pointer, so a stream of fresh pages cannot
  // flush the others' entries. The share is over half the buffer, so at most
  // one tenant holds it and that tenant owns one of the first CANDIDATES
  // entries. We settle it from registered state because the install comes
  // straight from the remap answer port.
  always_comb begin
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      for (int index = 0; index < TLB_ENTRIES; index++) begin
        candidate_match[candidate][index] = entry_valid[candidate] && entry_valid[index]
            && (entry_tenant[index] == entry_tenant[candidate]);
      end
      candidate_heavy[candidate] = $countones(candidate_match[candidate]) >= TLB_TENANT_ENTRIES;
    end
  end

  always_comb begin
    heavy_found  = 1'b0;
    heavy_tenant = '0;
    heavy_own    = '0;
    for (int candidate = CANDIDATES - 1; candidate >= 0; candidate--) begin
      if (candidate_heavy[candidate]) begin
        heavy_found  = 1'b1;
        heavy_tenant = entry_tenant[candidate];
        heavy_own    = candidate_match[candidate];
      end
    end
  end

  // Next own entry of the heavy tenant
  always_comb begin
    heavy_upper_found = 1'b0;
    heavy_upper_index = '0;
    heavy_lower_index = '0;
    for (int index = TLB_ENTRIES - 1; index >= 0; index--) begin
      if (heavy_own[index]) begin
        heavy_lower_index = TLB_W'(index);
        if (TLB_W'(index) >= evict_pointer) begin
          heavy_upper_found = 1'b1;
          heavy_upper_index = TLB_W'(index);
        end
      end
    end
  end

  assign heavy_index = heavy_upper_found ? heavy_upper_index : heavy_lower_index;
  assign heavy_next = heavy_index + 1'b1;
  assign evict_next = evict_pointer + 1'b1;

  // Install cycle
  assign install_heavy = heavy_found && (install_tenant == heavy_tenant);
  assign install_index = free_found ? free_index : (install_heavy ? heavy_index : evict_pointer);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evict_pointer <= '0;
    end else if (install_valid && !free_found) begin
      evict_pointer <= install_heavy ? heavy_next : evict_next;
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
