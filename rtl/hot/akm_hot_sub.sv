// One hotness sub-table: HOT_SETS_PER_SUB sets of HOT_WAYS counters in a
// 1R1W RAM, updated by a read-modify-write pipeline at one operation per
// cycle. An operation is picked from the sweep, the drop queue and four lane
// queues, reads its set, compares the ways and picks a victim in the next
// stage, asks for an entry of its tenant's quota in the update stage, asks for
// a candidate place in the decide stage and writes the set one stage later.
module akm_hot_sub
  import akm_pkg::*;
  import akm_hot_pkg::*;
#(
    parameter logic [HOT_SUB_W-1:0] SUB_ID = '0
) (
    input logic clk,
    input logic rst_n,

    input logic                 clear_valid,
    input logic [HOT_SET_W-1:0] clear_set,

    input  logic            [NUM_BANKS-1:0] lane_valid,
    input  akm_hot_update_t [NUM_BANKS-1:0] lane_update,
    output logic            [NUM_BANKS-1:0] lane_ready,

    input  logic                drop_valid,
    input  logic [  PAGE_W-1:0] drop_page,
    input  logic [TENANT_W-1:0] drop_tenant,
    output logic                drop_ready,

    input logic                 sweep_valid,
    input logic [HOT_SET_W-1:0] sweep_set,

    input logic [NUM_TENANTS-1:0]                  over_quota,
    input logic [NUM_TENANTS-1:0][HOT_COUNT_W-1:0] threshold,

    output logic                alloc_request,
    output logic [TENANT_W-1:0] alloc_tenant,
    input  logic                alloc_grant,
    output logic                cand_request,
    output logic [TENANT_W-1:0] cand_tenant,
    input  logic                cand_accept,

    output logic                              event_alloc,
    output logic [TENANT_W-1:0]               event_alloc_tenant,
    output logic [HOT_WAYS-1:0]               event_free,
    output logic [HOT_WAYS-1:0][TENANT_W-1:0] event_free_tenant,
    output logic                              event_push,
    output logic [TENANT_W-1:0]               event_push_tenant,
    output logic [  PAGE_W-1:0]               event_push_page,
    output logic                              event_dropped,
    output logic                              event_untracked
);

  localparam int unsigned SET_BITS = $bits(akm_hot_set_t);
  localparam int unsigned DROP_BITS = PAGE_W + TENANT_W;
  localparam int unsigned LANE_COUNT_W = $clog2(HOT_LANE_QUEUE_DEPTH + 1);
  localparam int unsigned DROP_COUNT_W = $clog2(HOT_DROP_QUEUE_DEPTH + 1);
  localparam int unsigned LANE_W = $clog2(NUM_BANKS);

  typedef struct packed {
    logic found;
    logic [HOT_WAY_W-1:0] way;
  } pick_t;

  typedef struct packed {
    logic found;
    logic [HOT_WAY_W-1:0] way;
    logic [HOT_COUNT_W-1:0] count;
  } node_t;

  // Way with the lowest counter among those in mask, the lowest index on a tie
  function automatic pick_t lowest_of(input logic [HOT_WAYS-1:0] mask, input akm_hot_set_t set);
    node_t node[HOT_WAYS];
    for (int way = 0; way < HOT_WAYS; way++) begin
      node[way].found = mask[way];
      node[way].way   = HOT_WAY_W'(way);
      node[way].count = set[way].count;
    end
    for (int width = HOT_WAYS / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        if (node[2*index].found && (!node[2*index+1].found
            || (node[2*index].count <= node[2*index+1].count))) begin
          node[index] = node[2*index];
        end else begin
          node[index] = node[2*index+1];
        end
      end
    end
    return '{found: node[0].found, way: node[0].way};
  endfunction

  // Input queues
  logic [NUM_BANKS-1:0] lane_head_valid;
  akm_hot_update_t [NUM_BANKS-1:0] lane_head;
  logic [NUM_BANKS-1:0] lane_pop;
  logic [NUM_BANKS-1:0][LANE_COUNT_W-1:0] lane_count;
  logic drop_head_valid;
  logic [DROP_BITS-1:0] drop_head;
  logic drop_pop;
  logic [DROP_COUNT_W-1:0] drop_count;
  logic [NUM_BANKS-1:0] lane_grant;
  logic [LANE_W-1:0] lane_grant_idx;
  logic lane_grant_valid;

  logic sweep_pending;
  logic [HOT_SET_W-1:0] sweep_pending_set;

  // Pick and read stages
  logic issue;
  logic pick_valid;
  akm_hot_req_t pick;
  logic read_valid;
  akm_hot_req_t read_req;
  logic hold;
  logic wait_compare;
  logic wait_update;
  akm_hot_set_t ram_rdata;

  // Compare stage
  logic compare_valid;
  akm_hot_req_t compare_req;
  akm_hot_set_t compare_set;
  logic [HOT_TAG_W-1:0] compare_tag;
  logic [HOT_WAYS-1:0] hit_mask;
  logic [HOT_WAYS-1:0] free_mask;
  logic [HOT_WAYS-1:0] own_mask;
  logic [HOT_WAYS-1:0] over_mask;
  logic [HOT_WAYS-1:0] valid_mask;
  logic hit_any;
  logic [HOT_WAY_W-1:0] hit_way;
  logic free_any;
  logic [HOT_WAY_W-1:0] free_way;
  pick_t own_lowest;
  pick_t over_lowest;
  pick_t all_lowest;
  logic [HOT_WAY_W-1:0] alloc_way;

  // Update stage
  logic update_valid;
  akm_hot_req_t update_req;
  akm_hot_set_t update_set;
  logic update_hit;
  logic [HOT_WAY_W-1:0] update_hit_way;
  logic update_own_any;
  logic [HOT_WAY_W-1:0] update_own_way;
  logic [HOT_WAY_W-1:0] update_alloc_way;
  logic update_victim_valid;
  logic update_replace_own;
  logic [TENANT_W-1:0] hit_tenant;
  logic [HOT_COUNT_W-1:0] hit_count;
  logic [TENANT_W-1:0] victim_tenant;
  logic is_update;
  logic is_drop;
  logic is_sweep;
  logic placed;
  logic counted;
  logic [HOT_WAY_W-1:0] target_way;
  logic [TENANT_W-1:0] entry_tenant;
  logic [HOT_COUNT_W-1:0] threshold_sel;
  logic [HOT_COUNT_W-1:0] old_count;
  logic [HOT_COUNT_W-1:0] sum_count;
  logic [HOT_COUNT_W-1:0] half_count;
  logic may_cross;
  logic crossed;
  logic update_patch;
  akm_hot_set_t result_set;
  logic result_write;
  logic result_alloc;
  logic [HOT_WAYS-1:0] result_free;
  logic [HOT_WAYS-1:0][TENANT_W-1:0] result_free_tenant;

  // Decide stage
  logic decide_valid;
  akm_hot_op_e decide_op;
  logic [HOT_SET_W-1:0] decide_set_index;
  akm_hot_set_t decide_set;
  logic decide_behind_write;
  logic decide_behind_written;
  logic decide_write;
  logic decide_patch;
  logic [HOT_WAY_W-1:0] decide_way;
  logic decide_crossed;
  logic [TENANT_W-1:0] decide_tenant;
  logic [PAGE_W-1:0] decide_page;
  logic [HOT_COUNT_W-1:0] decide_sum;
  logic [HOT_COUNT_W-1:0] decide_half;
  akm_hot_set_t decide_base;
  akm_hot_set_t decide_result;

  // Write stage and the cycle after it
  logic write_valid;
  logic write_enable;
  logic [HOT_SET_W-1:0] write_set;
  akm_hot_set_t write_data;
  logic written_valid;
  logic [HOT_SET_W-1:0] written_set;
  akm_hot_set_t written_data;

  // Lane queues
  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_lane_queue
    akm_fifo #(
        .WIDTH($bits(akm_hot_update_t)),
        .DEPTH(HOT_LANE_QUEUE_DEPTH)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(lane_valid[lane]),
        .push_ready(lane_ready[lane]),
        .push_data(lane_update[lane]),
        .pop_valid(lane_head_valid[lane]),
        .pop_ready(lane_pop[lane]),
        .pop_data(lane_head[lane]),
        .count(lane_count[lane])
    );
  end

  // Drop queue
  akm_fifo #(
      .WIDTH(DROP_BITS),
      .DEPTH(HOT_DROP_QUEUE_DEPTH)
  ) u_drop_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(drop_valid),
      .push_ready(drop_ready),
      .push_data({drop_page, drop_tenant}),
      .pop_valid(drop_head_valid),
      .pop_ready(drop_pop),
      .pop_data(drop_head),
      .count(drop_count)
  );

  akm_rr_arb #(
      .N(NUM_BANKS)
  ) u_lane_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(lane_head_valid),
      .advance(issue && !sweep_pending && !drop_head_valid),
      .grant(lane_grant),
      .grant_idx(lane_grant_idx),
      .grant_valid(lane_grant_valid)
  );

  // Sweep slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_pending <= 1'b0;
    end else if (sweep_valid) begin
      sweep_pending <= 1'b1;
    end else if (issue) begin
      sweep_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_valid) begin
      sweep_pending_set <= sweep_set;
    end
  end

  // Pick: sweep first, then drops, then the lanes round robin
  assign issue = !hold;
  assign drop_pop = issue && !sweep_pending;
  assign lane_pop = (issue && !sweep_pending && !drop_head_valid) ? lane_grant : '0;

  always_comb begin
    pick_valid = 1'b1;
    pick = '0;
    if (sweep_pending) begin
      pick.op  = HOT_OP_SWEEP;
      pick.set = sweep_pending_set;
    end else if (drop_head_valid) begin
      pick.op = HOT_OP_DROP;
      pick.update.page = drop_head[DROP_BITS-1:TENANT_W];
      pick.update.tenant = drop_head[TENANT_W-1:0];
      pick.set = hot_set_of(pick.update.page);
    end else begin
      pick_valid = lane_grant_valid;
      pick.op = HOT_OP_UPDATE;
      pick.update = lane_head[lane_grant_idx];
      pick.set = hot_set_of(pick.update.page);
    end
  end

  // Read stage
  // An operation on the set of the one in the compare stage waits here a
  // cycle, and so does one behind a drop or a possible crossing in the update
  // stage, whose counter is only known in the decide stage. The compare stage
  // thus never needs a result that is still being formed. Drops change no
  // tag, so a drop behind a drop goes on and takes the newer set from the
  // write stage or the register behind it when it reaches the decide stage.
  assign wait_compare = compare_valid && (read_req.set == compare_req.set)
      && !((read_req.op == HOT_OP_DROP) && (compare_req.op == HOT_OP_DROP));
  assign wait_update = update_patch && (read_req.set == update_req.set)
      && !((read_req.op == HOT_OP_DROP) && is_drop);
  assign hold = read_valid && (wait_compare || wait_update);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else if (issue) begin
      read_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_req <= pick;
    end
  end

  akm_ram_1r1w #(
      .WIDTH(SET_BITS),
      .DEPTH(HOT_SETS_PER_SUB)
  ) u_table (
      .clk(clk),
      .we(clear_valid || write_enable),
      .waddr(clear_valid ? clear_set : write_set),
      .wdata(clear_valid ? '0 : write_data),
      .re(read_valid),
      .raddr(read_req.set),
      .rdata(ram_rdata)
  );

  // Compare stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_valid <= 1'b0;
    end else begin
      compare_valid <= read_valid && !hold;
    end
  end

  always_ff @(posedge clk) begin
    compare_req <= read_req;
  end

  // The RAM still returns the old set when it was written in this cycle or
  // the one before, so we take the newer copy from the decide or write stage.
  always_comb begin
    if (decide_valid && (decide_set_index == compare_req.set)) begin
      compare_set = decide_set;
    end else if (write_valid && (write_set == compare_req.set)) begin
      compare_set = write_data;
    end else if (written_valid && (written_set == compare_req.set)) begin
      compare_set = written_data;
    end else begin
      compare_set = ram_rdata;
    end
  end

  assign compare_tag = hot_tag_of(compare_req.update.page);

  always_comb begin
    for (int way = 0; way < HOT_WAYS; way++) begin
      valid_mask[way] = compare_set[way].valid;
      hit_mask[way] = compare_set[way].valid && (compare_set[way].tag == compare_tag);
      free_mask[way] = !compare_set[way].valid;
      own_mask[way] = compare_set[way].valid
          && (compare_set[way].tenant == compare_req.update.tenant);
      over_mask[way] = compare_set[way].valid && !own_mask[way]
          && over_quota[compare_set[way].tenant];
    end
  end

  always_comb begin
    hit_any  = 1'b0;
    hit_way  = '0;
    free_any = 1'b0;
    free_way = '0;
    for (int way = HOT_WAYS - 1; way >= 0; way--) begin
      if (hit_mask[way]) begin
        hit_any = 1'b1;
        hit_way = HOT_WAY_W'(way);
      end
      if (free_mask[way]) begin
        free_any = 1'b1;
        free_way = HOT_WAY_W'(way);
      end
    end
  end

  assign own_lowest  = lowest_of(own_mask, compare_set);
  assign over_lowest = lowest_of(over_mask, compare_set);
  assign all_lowest  = lowest_of(valid_mask, compare_set);

  always_comb begin
    if (free_any) begin
      alloc_way = free_way;
    end else if (over_lowest.found) begin
      alloc_way = over_lowest.way;
    end else begin
      alloc_way = all_lowest.way;
    end
  end

  // Update stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= compare_valid;
    end
  end

  // The victim is a way of the same tenant only when the set is full and no
  // other tenant is over its quota.
  always_ff @(posedge clk) begin
    update_req <= compare_req;
    update_set <= compare_set;
    update_hit <= hit_any;
    update_hit_way <= hit_way;
    update_own_any <= own_lowest.found;
    update_own_way <= own_lowest.way;
    update_alloc_way <= alloc_way;
    update_victim_valid <= !free_any;
    update_replace_own <= !free_any && !over_lowest.found && own_mask[all_lowest.way];
  end

  assign is_update = update_valid && (update_req.op == HOT_OP_UPDATE);
  assign is_drop = update_valid && (update_req.op == HOT_OP_DROP);
  assign is_sweep = update_valid && (update_req.op == HOT_OP_SWEEP);
  assign hit_tenant = update_set[update_hit_way].tenant;
  assign hit_count = update_set[update_hit_way].count;
  assign victim_tenant = update_set[update_alloc_way].tenant;

  // A miss that would take a way of its own tenant does not change the
  // tenant's entry count, so it needs no grant.
  assign alloc_request = is_update && !update_hit && !update_replace_own;
  assign alloc_tenant = update_req.update.tenant;
  assign placed = is_update && !update_hit && (update_replace_own || alloc_grant || update_own_any);
  assign counted = update_hit || placed;

  always_comb begin
    if (update_hit) begin
      target_way = update_hit_way;
    end else if (update_replace_own || alloc_grant) begin
      target_way = update_alloc_way;
    end else begin
      target_way = update_own_way;
    end
  end

  assign entry_tenant = (is_update && update_hit) ? hit_tenant : update_req.update.tenant;
  assign threshold_sel = threshold[entry_tenant];
  assign old_count = update_hit ? hit_count : '0;
  assign sum_count = hot_saturate(HOT_SUM_W'(old_count) + HOT_SUM_W'(update_req.update.count));
  assign half_count = threshold_sel >> 1;
  assign may_cross = is_update && !update_req.update.in_hbm && (threshold_sel != '0)
      && (old_count < threshold_sel)
      && (hot_saturate(
      HOT_SUM_W'(old_count) + HOT_SUM_W'(update_req.update.count)
  ) >= threshold_sel);
  assign crossed = may_cross && counted;
  assign update_patch = is_drop || may_cross;

  always_comb begin
    result_set = update_set;
    result_write = 1'b0;
    result_alloc = 1'b0;
    result_free = '0;
    result_free_tenant = '0;
    if (is_sweep) begin
      for (int way = 0; way < HOT_WAYS; way++) begin
        result_free_tenant[way] = update_set[way].tenant;
        if (update_set[way].valid) begin
          result_write = 1'b1;
          result_set[way].count = update_set[way].count >> 1;
          if (update_set[way].count <= HOT_COUNT_W'(1)) begin
            result_set[way].valid = 1'b0;
            result_free[way] = 1'b1;
          end
        end
      end
    end else if (is_drop && update_hit) begin
      result_write = 1'b1;
    end else if (is_update && counted) begin
      result_write = 1'b1;
      result_set[target_way].valid = 1'b1;
      result_set[target_way].tenant = entry_tenant;
      result_set[target_way].count = sum_count;
      result_set[target_way].tag = hot_tag_of(update_req.update.page);
      if (!update_hit && !update_replace_own && alloc_grant) begin
        result_alloc = 1'b1;
        result_free[target_way] = update_victim_valid;
        result_free_tenant[target_way] = victim_tenant;
      end
    end
  end

  // Entry events leave with the grant, so the quota counts see them a cycle
  // before the table write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_alloc <= 1'b0;
      event_free <= '0;
      event_untracked <= 1'b0;
    end else begin
      event_alloc <= result_alloc;
      event_free <= result_free;
      event_untracked <= is_update && !counted;
    end
  end

  always_ff @(posedge clk) begin
    event_alloc_tenant <= update_req.update.tenant;
    event_free_tenant  <= result_free_tenant;
  end

  // Decide stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_valid <= 1'b0;
      decide_behind_write <= 1'b0;
      decide_behind_written <= 1'b0;
    end else begin
      decide_valid <= update_valid;
      decide_behind_write <= is_drop && decide_valid && (update_req.set == decide_set_index);
      decide_behind_written <= is_drop && write_valid && (update_req.set == write_set);
    end
  end

  always_ff @(posedge clk) begin
    decide_op <= update_req.op;
    decide_set_index <= update_req.set;
    decide_set <= result_set;
    decide_write <= result_write;
    decide_patch <= (is_drop && update_hit) || crossed;
    decide_way <= target_way;
    decide_crossed <= crossed;
    decide_tenant <= entry_tenant;
    decide_page <= update_req.update.page;
    decide_sum <= sum_count;
    decide_half <= half_count;
  end

  // A drop sets the counter to half the threshold, and so does a crossing
  // that finds its tenant's candidate places full
  assign cand_request = decide_valid && decide_crossed;
  assign cand_tenant  = decide_tenant;

  always_comb begin
    if (decide_behind_write) begin
      decide_base = write_data;
    end else if (decide_behind_written) begin
      decide_base = written_data;
    end else begin
      decide_base = decide_set;
    end
  end

  always_comb begin
    decide_result = decide_base;
    if (decide_patch) begin
      decide_result[decide_way].count = (decide_crossed && cand_accept) ? decide_sum : decide_half;
    end
  end

  // Write stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_enable <= 1'b0;
      event_push <= 1'b0;
      event_dropped <= 1'b0;
    end else begin
      write_valid <= decide_valid;
      write_enable <= decide_valid && decide_write;
      event_push <= cand_request && cand_accept;
      event_dropped <= cand_request && !cand_accept;
    end
  end

  always_ff @(posedge clk) begin
    write_set <= decide_set_index;
    write_data <= decide_result;
    event_push_tenant <= decide_tenant;
    event_push_page <= decide_page;
  end

  // The cycle after the write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_valid <= 1'b0;
    end else begin
      written_valid <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    written_set  <= write_set;
    written_data <= write_data;
  end

endmodule
