// Remap cache shared by the four lanes, with its walker and table-write port.
// Lookups queue per lane and cross to the sub-bank of their page, where a
// round robin takes one per cycle. Hits and walk results land in the lane's
// lookup slots, which answer the lane one per cycle in any order. Shootdowns
// from the migration engine pass straight to every lane in the cycle they are
// accepted and clear the page from the cache and from walks in flight.
module akm_remap
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,
    akm_cfg_if.unit cfg,
    akm_remap_if.remap lane[NUM_BANKS],
    akm_shootdown_if.remap mig,
    akm_remap_order_if.remap order,
    akm_mem_if.src mem,
    akm_fault_if.src fault
);

  logic running;

  akm_remap_req_t [NUM_BANKS-1:0] lane_req;
  logic [NUM_BANKS-1:0] lane_push_ready;
  logic [NUM_BANKS-1:0] lane_open;
  logic [NUM_BANKS-1:0] head_valid;
  akm_remap_req_t [NUM_BANKS-1:0] head;
  logic [NUM_BANKS-1:0] head_pop;
  logic [NUM_BANKS-1:0][$clog2(REMAP_LANE_FIFO_DEPTH+1)-1:0] queue_count;
  logic [NUM_BANKS-1:0][REMAP_SUB_W-1:0] head_sub;

  logic [REMAP_SUBBANKS-1:0][NUM_BANKS-1:0] sub_request;
  logic [REMAP_SUBBANKS-1:0][NUM_BANKS-1:0] sub_grant;
  logic [REMAP_SUBBANKS-1:0][BANK_W-1:0] sub_pick;
  logic [REMAP_SUBBANKS-1:0] sub_any;
  logic [REMAP_SUBBANKS-1:0] sub_ready;
  akm_remap_lookup_t [REMAP_SUBBANKS-1:0] sub_lookup;

  logic [REMAP_SUBBANKS-1:0] hit_valid;
  akm_remap_lookup_t [REMAP_SUBBANKS-1:0] hit;
  akm_entry_kept_t [REMAP_SUBBANKS-1:0] hit_entry;

  logic [REMAP_SUBBANKS-1:0] miss_valid;
  logic [REMAP_SUBBANKS-1:0] miss_ready;
  akm_remap_lookup_t [REMAP_SUBBANKS-1:0] miss;

  logic [REMAP_SUBBANKS-1:0] install_valid;
  logic [REMAP_SUBBANKS-1:0][PAGE_W-1:0] install_page;
  akm_entry_kept_t [REMAP_SUBBANKS-1:0] install_entry;

  logic wait_valid;
  logic [BANK_W-1:0] wait_lane;
  logic [REMAP_TAG_W-1:0] wait_tag;
  logic [WALK_W-1:0] wait_walk;
  logic [ENTRY_IDX_W-1:0] wait_index;

  logic capture_valid;
  logic [WALK_W-1:0] capture_walk;
  logic capture_err;
  akm_entry_kept_t [ENTRIES_PER_TABLE_LINE-1:0] capture_entries;

  logic [NUM_BANKS-1:0] lane_hit_valid;
  logic [NUM_BANKS-1:0][REMAP_TAG_W-1:0] lane_hit_tag;
  akm_entry_kept_t [NUM_BANKS-1:0] lane_hit_entry;
  logic [NUM_BANKS-1:0] slot_rsp_valid;
  akm_remap_rsp_t [NUM_BANKS-1:0] slot_rsp;

  logic shoot_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Shootdown broadcast
  assign mig.shoot_ready = running;
  assign shoot_fire = mig.shoot_valid && mig.shoot_ready;

  // Lane ports and their queues
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_lane
    assign lane_req[b] = lane[b].req;
    assign lane[b].req_ready = running && lane_push_ready[b];
    assign lane_open[b] = lane[b].req_valid && lane[b].req_ready;
    assign lane[b].rsp_valid = slot_rsp_valid[b];
    assign lane[b].rsp = slot_rsp[b];
    assign lane[b].shoot_valid = shoot_fire;
    assign lane[b].shoot_page = mig.shoot_page;

    akm_fifo #(
        .WIDTH($bits(akm_remap_req_t)),
        .DEPTH(REMAP_LANE_FIFO_DEPTH)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(lane_open[b]),
        .push_ready(lane_push_ready[b]),
        .push_data(lane_req[b]),
        .pop_valid(head_valid[b]),
        .pop_ready(head_pop[b]),
        .pop_data(head[b]),
        .count(queue_count[b])
    );

    assign head_sub[b] = remap_sub_of(head[b].page);
  end

  // Crossbar to the sub-banks
  always_comb begin
    for (int sub = 0; sub < REMAP_SUBBANKS; sub++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        sub_request[sub][b] = head_valid[b] && (head_sub[b] == REMAP_SUB_W'(sub));
      end
    end
  end

  always_comb begin
    head_pop = '0;
    for (int sub = 0; sub < REMAP_SUBBANKS; sub++) begin
      if (sub_ready[sub]) begin
        head_pop = head_pop | sub_grant[sub];
      end
    end
  end

  for (genvar sub = 0; sub < REMAP_SUBBANKS; sub++) begin : g_sub
    akm_rr_arb #(
        .N(NUM_BANKS)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(sub_request[sub]),
        .advance(sub_ready[sub]),
        .grant(sub_grant[sub]),
        .grant_idx(sub_pick[sub]),
        .grant_valid(sub_any[sub])
    );

    assign sub_lookup[sub] = '{
            lane: sub_pick[sub],
            tag: head[sub_pick[sub]].tag,
            page: head[sub_pick[sub]].page
        };

    akm_remap_sub #(
        .SUB_ID(REMAP_SUB_W'(sub))
    ) u_sub (
        .clk(clk),
        .rst_n(rst_n),
        .lookup_valid(sub_any[sub]),
        .lookup_ready(sub_ready[sub]),
        .lookup(sub_lookup[sub]),
        .hit_valid(hit_valid[sub]),
        .hit(hit[sub]),
        .hit_entry(hit_entry[sub]),
        .miss_valid(miss_valid[sub]),
        .miss_ready(miss_ready[sub]),
        .miss(miss[sub]),
        .install_valid(install_valid[sub]),
        .install_page(install_page[sub]),
        .install_entry(install_entry[sub]),
        .shoot_valid(shoot_fire),
        .shoot_page(mig.shoot_page)
    );
  end

  // Walker
  akm_remap_walker u_walker (
      .clk(clk),
      .rst_n(rst_n),
      .remap_base(cfg.cfg.remap_base),
      .miss_valid(miss_valid),
      .miss_ready(miss_ready),
      .miss(miss),
      .wait_valid(wait_valid),
      .wait_lane(wait_lane),
      .wait_tag(wait_tag),
      .wait_walk(wait_walk),
      .wait_index(wait_index),
      .capture_valid(capture_valid),
      .capture_walk(capture_walk),
      .capture_err(capture_err),
      .capture_entries(capture_entries),
      .install_valid(install_valid),
      .install_page(install_page),
      .install_entry(install_entry),
      .shoot_valid(shoot_fire),
      .shoot_page(mig.shoot_page),
      .write_valid(mig.write_valid),
      .write_ready(mig.write_ready),
      .write_page(mig.write_page),
      .write_entry(mig.write_entry),
      .write_done(mig.write_done),
      .write_err(mig.write_err),
      .write_pending(order.write_pending),
      .rebuild_reads_out(order.reads_out),
      .mem_req_valid(mem.req_valid),
      .mem_req_ready(mem.req_ready),
      .mem_req(mem.req),
      .mem_rsp_valid(mem.rsp_valid),
      .mem_rsp(mem.rsp),
      .fault_valid(fault.valid),
      .fault(fault.fault)
  );

  // Hits back to their lanes
  // Every sub-bank has the same latency and a lane hands over one lookup per
  // cycle, so a lane sees at most one hit per cycle.
  always_comb begin
    lane_hit_valid = '0;
    lane_hit_tag   = '0;
    lane_hit_entry = '0;
    for (int sub = 0; sub < REMAP_SUBBANKS; sub++) begin
      if (hit_valid[sub]) begin
        lane_hit_valid[hit[sub].lane] = 1'b1;
        lane_hit_tag[hit[sub].lane]   = hit[sub].tag;
        lane_hit_entry[hit[sub].lane] = hit_entry[sub];
      end
    end
  end

  // Lookup slots
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_slots
    akm_remap_slots u_slots (
        .clk(clk),
        .rst_n(rst_n),
        .open_valid(lane_open[b]),
        .open_tag(lane_req[b].tag),
        .hit_valid(lane_hit_valid[b]),
        .hit_tag(lane_hit_tag[b]),
        .hit_entry(lane_hit_entry[b]),
        .wait_valid(wait_valid && (wait_lane == BANK_W'(b))),
        .wait_tag(wait_tag),
        .wait_walk(wait_walk),
        .wait_index(wait_index),
        .capture_valid(capture_valid),
        .capture_walk(capture_walk),
        .capture_err(capture_err),
        .capture_entries(capture_entries),
        .rsp_valid(slot_rsp_valid[b]),
        .rsp(slot_rsp[b])
    );
  end

endmodule
