// One sub-bank of the remap cache, REMAP_SETS_PER_SUB sets of REMAP_WAYS ways.
// A lookup reads its set from one 1R1W RAM per way, compares the page tags
// against the valid flops in the next cycle and leaves as a hit or a miss one
// cycle later. Installs use the RAM write ports, so they never stall lookups,
// and a shootdown clears every valid bit of the page's set at once.
module akm_remap_sub
  import akm_pkg::*;
  import akm_lane_pkg::*;
#(
    parameter logic [REMAP_SUB_W-1:0] SUB_ID = '0
) (
    input logic clk,
    input logic rst_n,

    input  logic              lookup_valid,
    output logic              lookup_ready,
    input  akm_remap_lookup_t lookup,

    output logic              hit_valid,
    output akm_remap_lookup_t hit,
    output akm_entry_kept_t   hit_entry,

    output logic              miss_valid,
    input  logic              miss_ready,
    output akm_remap_lookup_t miss,

    input logic                         install_valid,
    input logic            [PAGE_W-1:0] install_page,
    input akm_entry_kept_t              install_entry,

    input logic              shoot_valid,
    input logic [PAGE_W-1:0] shoot_page
);

  localparam int unsigned MISS_COUNT_W = $clog2(REMAP_MISS_DEPTH + 1);
  localparam int unsigned PIPE_COUNT_W = MISS_COUNT_W + 1;

  logic running;
  logic [REMAP_SETS_PER_SUB-1:0][REMAP_WAYS-1:0] way_valid;

  logic lookup_fire;
  logic [REMAP_SET_W-1:0] lookup_set;

  logic [REMAP_SET_W-1:0] install_set;
  logic [REMAP_WAYS-1:0] install_free;
  logic install_free_found;
  logic [REMAP_WAY_W-1:0] install_free_way;
  logic [REMAP_WAY_W-1:0] install_way;
  logic [REMAP_WAY_W-1:0] evict_pointer;
  akm_remap_way_t install_data;

  logic [REMAP_SET_W-1:0] shoot_set;
  logic shoot_here;

  akm_remap_way_t [REMAP_WAYS-1:0] read_data;

  logic compare_valid;
  akm_remap_lookup_t compare_lookup;
  logic forward_valid;
  logic [REMAP_SET_W-1:0] forward_set;
  logic [REMAP_WAY_W-1:0] forward_way;
  akm_remap_way_t forward_data;
  akm_remap_way_t [REMAP_WAYS-1:0] compare_data;
  logic [REMAP_WAYS-1:0] compare_hit;
  logic compare_any;
  akm_entry_kept_t compare_entry;

  logic result_valid;
  akm_remap_lookup_t result_lookup;
  logic result_hit;
  akm_entry_kept_t result_entry;

  logic miss_push;
  logic miss_push_ready;
  logic [MISS_COUNT_W-1:0] miss_count;
  logic [PIPE_COUNT_W-1:0] miss_claimed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Admission
  // Every lookup in the pipeline may still turn into a miss, so a new one is
  // taken only while the miss queue has room for all of them.
  assign miss_claimed = PIPE_COUNT_W'(miss_count) + PIPE_COUNT_W'(compare_valid)
      + PIPE_COUNT_W'(result_valid);
  assign lookup_ready = running && (miss_claimed < PIPE_COUNT_W'(REMAP_MISS_DEPTH));
  assign lookup_fire = lookup_valid && lookup_ready;
  assign lookup_set = remap_set_of(lookup.page);

  // Install victim
  assign install_set = remap_set_of(install_page);
  assign install_free = ~way_valid[install_set];

  always_comb begin
    install_free_found = 1'b0;
    install_free_way   = '0;
    for (int way = REMAP_WAYS - 1; way >= 0; way--) begin
      if (install_free[way]) begin
        install_free_found = 1'b1;
        install_free_way   = REMAP_WAY_W'(way);
      end
    end
  end

  assign install_way  = install_free_found ? install_free_way : evict_pointer;
  assign install_data = '{tag: remap_tag_of(install_page), entry: install_entry};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evict_pointer <= '0;
    end else if (install_valid && !install_free_found) begin
      evict_pointer <= evict_pointer + 1'b1;
    end
  end

  // Valid bits
  assign shoot_set  = remap_set_of(shoot_page);
  assign shoot_here = shoot_valid && (remap_sub_of(shoot_page) == SUB_ID);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      way_valid <= '0;
    end else begin
      if (shoot_here) begin
        way_valid[shoot_set] <= '0;
      end
      if (install_valid) begin
        way_valid[install_set][install_way] <= 1'b1;
      end
    end
  end

  // Way arrays
  // At the reduced size a way array is far below the macro threshold, but we
  // still place it in a macro, as at full size. In flops the 32 arrays would
  // cost over 12,000 flip-flops and their read muxes.
  for (genvar way = 0; way < REMAP_WAYS; way++) begin : g_way
    akm_ram_1r1w #(
        .WIDTH($bits(akm_remap_way_t)),
        .DEPTH(REMAP_SETS_PER_SUB),
        .FORCE_MACRO(1'b1)
    ) u_ram (
        .clk(clk),
        .we(install_valid && (install_way == REMAP_WAY_W'(way))),
        .waddr(install_set),
        .wdata(install_data),
        .re(lookup_fire),
        .raddr(lookup_set),
        .rdata(read_data[way])
    );
  end

  // Compare stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_valid <= 1'b0;
      forward_valid <= 1'b0;
    end else begin
      compare_valid <= lookup_fire;
      forward_valid <= install_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_fire) begin
      compare_lookup <= lookup;
    end
    forward_set  <= install_set;
    forward_way  <= install_way;
    forward_data <= install_data;
  end

  // An install in the cycle of the read leaves that way's read data undefined,
  // so we take the written value instead.
  always_comb begin
    compare_data = read_data;
    if (forward_valid && (forward_set == remap_set_of(compare_lookup.page))) begin
      compare_data[forward_way] = forward_data;
    end
  end

  always_comb begin
    compare_any   = 1'b0;
    compare_entry = '0;
    for (int way = REMAP_WAYS - 1; way >= 0; way--) begin
      compare_hit[way] = way_valid[remap_set_of(compare_lookup.page)][way] &&
          (compare_data[way].tag == remap_tag_of(compare_lookup.page));
      if (compare_hit[way]) begin
        compare_any   = 1'b1;
        compare_entry = compare_data[way].entry;
      end
    end
  end

  // Result stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= compare_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (compare_valid) begin
      result_lookup <= compare_lookup;
      result_hit <= compare_any;
      result_entry <= compare_entry;
    end
  end

  assign hit_valid = result_valid && result_hit;
  assign hit = result_lookup;
  assign hit_entry = result_entry;

  // Misses wait here for the walker
  assign miss_push = result_valid && !result_hit;

  akm_fifo #(
      .WIDTH($bits(akm_remap_lookup_t)),
      .DEPTH(REMAP_MISS_DEPTH)
  ) u_miss_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(miss_push),
      .push_ready(miss_push_ready),
      .push_data(result_lookup),
      .pop_valid(miss_valid),
      .pop_ready(miss_ready),
      .pop_data(miss),
      .count(miss_count)
  );

endmodule
