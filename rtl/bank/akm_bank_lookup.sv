// S2 of the bank pipeline: 16-way tag and filter compares and victim choice
module akm_bank_lookup
  import akm_pkg::*;
  import akm_bank_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input  akm_op_e                        op,
    input  logic         [LINE_ADDR_W-1:0] line,
    input  logic         [ BANK_SET_W-1:0] set,
    input  logic         [  BANK_WAYS-1:0] way_mask,
    input  logic         [LINE_ADDR_W-1:0] flush_lo,
    input  logic         [LINE_ADDR_W-1:0] flush_hi,
    input  akm_tag_set_t                   tag_set,
    input  akm_sf_set_t                    sf_set,
    output akm_lookup_t                    result
);

  logic way_probe;
  logic [BANK_TAG_W-1:0] line_tag;
  logic [BANK_WAYS-1:0] way_valid;
  logic [BANK_WAYS-1:0] hit_vec;
  logic [BANK_WAYS-1:0] allowed_ways;
  logic [BANK_WAY_W-1:0] victim_way;
  logic [SF_WAYS-1:0] sf_vec;
  logic [SF_WAYS-1:0] sf_free_vec;
  logic [SF_WAYS-1:0] sf_evictable;
  logic [BANK_WAY_W-1:0] sf_victim_way;
  logic [BANK_WAY_W-1:0] probe_way;
  logic [LINE_ADDR_W-1:0] probe_line;

  assign way_probe = is_way_probe_op(op);
  assign line_tag  = bank_tag_of(line);

  // Bank ways
  always_comb begin
    result.hit_way = '0;
    for (int w = 0; w < BANK_WAYS; w++) begin
      way_valid[w] = tag_set.way[w].state != MESI_I;
      hit_vec[w]   = way_valid[w] && tag_set.way[w].tag == line_tag;
      if (hit_vec[w]) begin
        result.hit_way = BANK_WAY_W'(w);
      end
    end
    result.hit = |hit_vec && !way_probe;
  end

  assign allowed_ways = (way_mask == '0) ? '1 : way_mask;

  akm_plru u_victim (
      .bits(tag_set.plru),
      .allowed(allowed_ways),
      .free(~way_valid),
      .victim_way(victim_way)
  );

  assign result.victim_way   = victim_way;
  assign result.victim_dirty = way_valid[victim_way] && tag_set.way[victim_way].dirty;
  assign result.victim_line  = line_of(BANK_W'(BANK_ID), set, tag_set.way[victim_way].tag);

  // Snoop filter ways
  always_comb begin
    result.sf_way = '0;
    result.sf_free_any = 1'b0;
    result.sf_free_way = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      sf_vec[w] = (sf_set.way[w].state != HOST_NONE || sf_set.way[w].lock) &&
          sf_set.way[w].tag == line_tag;
      sf_free_vec[w] = sf_set.way[w].state == HOST_NONE && !sf_set.way[w].lock;
      sf_evictable[w] = sf_set.way[w].state != HOST_NONE && !sf_set.way[w].lock;
      if (sf_vec[w]) begin
        result.sf_way = BANK_WAY_W'(w);
      end
    end
    for (int w = SF_WAYS - 1; w >= 0; w--) begin
      if (sf_free_vec[w]) begin
        result.sf_free_any = 1'b1;
        result.sf_free_way = BANK_WAY_W'(w);
      end
    end
    result.sf_hit = |sf_vec && !way_probe;
  end

  akm_plru u_sf_victim (
      .bits(sf_set.plru),
      .allowed(sf_evictable),
      .free('0),
      .victim_way(sf_victim_way)
  );

  assign result.sf_victim_valid = |sf_evictable;
  assign result.sf_victim_way = sf_victim_way;
  assign result.sf_victim_line = line_of(BANK_W'(BANK_ID), set, sf_set.way[sf_victim_way].tag);

  // Way probes
  assign probe_way = line[BANK_SET_W+:BANK_WAY_W];
  assign probe_line = line_of(BANK_W'(BANK_ID), set, tag_set.way[probe_way].tag);
  assign result.probe_way = probe_way;
  assign result.probe_line = probe_line;
  assign result.probe_in_range = way_valid[probe_way] && probe_line >= flush_lo &&
      probe_line <= flush_hi;

endmodule
