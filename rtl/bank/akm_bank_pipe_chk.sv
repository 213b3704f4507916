// Invariants of the bank pipeline, bound into every akm_bank_pipe
module akm_bank_pipe_chk
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input akm_cfg_t cfg,

    input logic         tag_write,
    input akm_tag_set_t tag_new,
    input akm_sf_set_t  sf_new,

    input logic                                                trk_alloc_valid,
    input logic           [   TRACKER_W-1:0]                   trk_alloc_idx,
    input akm_trk_entry_t                                      trk_alloc_entry,
    input logic           [    TRACKERS-1:0]                   trk_valid,
    input akm_trk_entry_t                                      trk_entry      [TRACKERS],
    input logic           [ NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] tenant_count,
    input logic           [MSHR_COUNT_W-1:0]                   trk_free_count,

    input logic rq_insert_valid,
    input logic rq_free_any,
    input logic claim_valid,
    input logic claim_new,
    input logic wbb_free_any,

    input logic                  s3_read,
    input logic [BANK_WAY_W-1:0] s3_way,
    input logic                  s4_write,
    input logic [BANK_WAY_W-1:0] s4_way
);

  logic [BANK_WAYS-1:0] bank_exclusive_listed;
  logic [SF_WAYS-1:0] host_exclusive_valid;
  logic alloc_line_busy;
  logic [MSHR_COUNT_W+TENANT_W-1:0] unused_reservation;
  logic alloc_tenant_pool;
  logic [TENANT_W-1:0] alloc_tenant;

  // Written sets against the filter written with them
  always_comb begin
    for (int w = 0; w < BANK_WAYS; w++) begin
      bank_exclusive_listed[w] = 1'b0;
      for (int v = 0; v < SF_WAYS; v++) begin
        if ((tag_new.way[w].state == MESI_E || tag_new.way[w].state == MESI_M) &&
            sf_new.way[v].state != HOST_NONE && sf_new.way[v].tag == tag_new.way[w].tag) begin
          bank_exclusive_listed[w] = 1'b1;
        end
      end
    end
    for (int v = 0; v < SF_WAYS; v++) begin
      host_exclusive_valid[v] = 1'b0;
      for (int w = 0; w < BANK_WAYS; w++) begin
        if (sf_new.way[v].state == HOST_E && tag_new.way[w].state != MESI_I &&
            sf_new.way[v].tag == tag_new.way[w].tag) begin
          host_exclusive_valid[v] = 1'b1;
        end
      end
    end
  end

  bank_exclusive_not_at_host :
  assert property (@(posedge clk) disable iff (!rst_n) tag_write |-> bank_exclusive_listed == '0)
  else $error("%m: line E/M in the bank while the snoop filter lists the host");

  host_exclusive_not_in_bank :
  assert property (@(posedge clk) disable iff (!rst_n) tag_write |-> host_exclusive_valid == '0)
  else $error("%m: line exclusive at the host while valid in the bank");

  // One tracker per line
  always_comb begin
    alloc_line_busy = 1'b0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (trk_valid[i] && trk_entry[i].line == trk_alloc_entry.line) begin
        alloc_line_busy = 1'b1;
      end
    end
  end

  one_tracker_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) trk_alloc_valid |-> !alloc_line_busy)
  else $error("%m: second tracker for line %h", trk_alloc_entry.line);

  tracker_free_on_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) trk_alloc_valid |-> !trk_valid[trk_alloc_idx])
  else $error("%m: tracker %0d allocated while busy", trk_alloc_idx);

  // Tenant limits, recomputed exactly
  assign alloc_tenant_pool = trk_alloc_valid && trk_alloc_idx < TRACKER_W'(MSHRS);
  assign alloc_tenant = trk_alloc_entry.tenant;

  always_comb begin
    unused_reservation = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (cfg.mshr_min[t] > tenant_count[t]) begin
        unused_reservation = unused_reservation +
            (MSHR_COUNT_W + TENANT_W)'(cfg.mshr_min[t] - tenant_count[t]);
      end
    end
  end

  tenant_below_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_tenant_pool |-> tenant_count[alloc_tenant] < cfg.mshr_max[alloc_tenant])
  else $error("%m: tenant %0d took an MSHR at its limit", alloc_tenant);

  tenant_reservation_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_tenant_pool && tenant_count[alloc_tenant] >= cfg.mshr_min[alloc_tenant] |->
      (MSHR_COUNT_W + TENANT_W)'(trk_free_count) > unused_reservation)
  else $error("%m: tenant %0d took a reserved MSHR", alloc_tenant);

  // Space was there
  replay_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) rq_insert_valid |-> rq_free_any)
  else $error("%m: replay insert with the queue full");

  wbb_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim_valid && claim_new |-> wbb_free_any)
  else $error("%m: write-back buffer claim with no free entry");

  // The bubble after a writer keeps the data sub-banks single-ported
  data_port_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_read && s4_write |-> s3_way[BANK_WAY_W-1-:2] != s4_way[BANK_WAY_W-1-:2])
  else $error("%m: data read and write on one sub-bank");

endmodule

bind akm_bank_pipe akm_bank_pipe_chk u_akm_bank_pipe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .tag_write(s2.valid),
    .tag_new(tag_new),
    .sf_new(sf_new),
    .trk_alloc_valid(trk_alloc_valid),
    .trk_alloc_idx(trk_alloc_idx),
    .trk_alloc_entry(trk_alloc_entry),
    .trk_valid(trk_valid),
    .trk_entry(trk_entry),
    .tenant_count(tenant_count),
    .trk_free_count(trk_free_count),
    .rq_insert_valid(rq_insert_valid),
    .rq_free_any(rq_free_any),
    .claim_valid(claim_valid),
    .claim_new(claim_new),
    .wbb_free_any(wbb_free_any),
    .s3_read(s3_action.valid && s3_action.data_read),
    .s3_way(s3_action.way),
    .s4_write(s4_action.valid && s4_action.data_write),
    .s4_way(s4_action.way)
);
