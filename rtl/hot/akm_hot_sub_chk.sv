// Checker bound to every hotness sub-table
module akm_hot_sub_chk
  import akm_pkg::*;
  import akm_hot_pkg::*;
#(
    parameter logic [HOT_SUB_W-1:0] SUB_ID = '0
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic            [NUM_BANKS-1:0]      lane_valid,
    input akm_hot_update_t [NUM_BANKS-1:0]      lane_update,
    input logic                                 drop_valid,
    input logic            [   PAGE_W-1:0]      drop_page,
    input logic                                 sweep_valid,
    input logic                                 sweep_pending,
    input logic                                 compare_valid,
    input logic            [HOT_SET_W-1:0]      compare_set,
    input logic                                 update_valid,
    input logic            [HOT_SET_W-1:0]      update_set,
    input akm_hot_op_e                          compare_op,
    input akm_hot_op_e                          update_op,
    input logic                                 decide_valid,
    input logic            [HOT_SET_W-1:0]      decide_set,
    input akm_hot_op_e                          decide_op,
    input logic                                 decide_patch,
    input logic            [ HOT_WAYS-1:0]      hit_mask,
    input logic                                 alloc_request,
    input logic                                 alloc_grant,
    input logic                                 cand_request,
    input logic                                 cand_accept,
    input logic                                 clear_valid,
    input logic                                 write_enable,
    input logic            [NUM_BANKS-1:0][2:0] lane_count,
    input logic            [          4:0]      drop_count,
    input logic                                 free_any,
    input logic                                 lowest_found
);

  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_lane
    lane_in_sub :
    assert property (@(posedge clk) disable iff (!rst_n) lane_valid[lane] |-> hot_sub_of(
        lane_update[lane].page
    ) == SUB_ID)
    else $error("%m: update of page %h in the wrong sub-table", lane_update[lane].page);

    cover_lane_queue_full :
    cover property (@(posedge clk) disable iff (!rst_n)
        lane_count[lane] == 3'(HOT_LANE_QUEUE_DEPTH));
  end

  cover_drop_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) drop_count >= 5'd2);

  drop_in_sub :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> hot_sub_of(
      drop_page
  ) == SUB_ID)
  else $error("%m: drop of page %h in the wrong sub-table", drop_page);

  // The read stage holds an operation on the set just ahead of it, unless
  // both are drops
  no_adjacent_set :
  assert property (@(posedge clk) disable iff (!rst_n) compare_valid && update_valid
      && (compare_set == update_set) |-> (compare_op == HOT_OP_DROP) && (update_op == HOT_OP_DROP))
  else $error("%m: set %0d in the compare and update stages at once", compare_set);

  // The compare stage takes a set from the decide stage only when it is
  // final there, unless both are drops
  no_patch_in_decide :
  assert property (@(posedge clk) disable iff (!rst_n) compare_valid && decide_valid
      && (compare_set == decide_set) && decide_patch
      |-> (compare_op == HOT_OP_DROP) && (decide_op == HOT_OP_DROP))
  else $error("%m: set %0d in the compare stage while the decide stage patches it", compare_set);

  // A set with no free way always has a lowest entry
  lowest_in_full_set :
  assert property (@(posedge clk) disable iff (!rst_n) compare_valid && !free_any |-> lowest_found)
  else $error("%m: no lowest entry in full set %0d", compare_set);

  one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) compare_valid |-> $onehot0(hit_mask))
  else $error("%m: page in two ways of set %0d", compare_set);

  // A sweep slot is taken before the next one comes
  sweep_taken :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_valid |-> !sweep_pending)
  else $error("%m: sweep slot missed");

  grant_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_grant |-> alloc_request)
  else $error("%m: allocation grant without a request");

  accept_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) cand_accept |-> cand_request)
  else $error("%m: candidate accepted without a request");

  no_write_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> !write_enable)
  else $error("%m: table write during the clear");

  cover_alloc_refused :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_request && !alloc_grant);

  cover_candidate_refused :
  cover property (@(posedge clk) disable iff (!rst_n) cand_request && !cand_accept);

endmodule

bind akm_hot_sub akm_hot_sub_chk #(
    .SUB_ID(SUB_ID)
) u_akm_hot_sub_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lane_valid(lane_valid),
    .lane_update(lane_update),
    .drop_valid(drop_valid),
    .drop_page(drop_page),
    .sweep_valid(sweep_valid),
    .sweep_pending(sweep_pending),
    .compare_valid(compare_valid),
    .compare_set(compare_req.set),
    .update_valid(update_valid),
    .update_set(update_req.set),
    .compare_op(compare_req.op),
    .update_op(update_req.op),
    .decide_valid(decide_valid),
    .decide_set(decide_set_index),
    .decide_op(decide_op),
    .decide_patch(decide_patch),
    .hit_mask(hit_mask),
    .alloc_request(alloc_request),
    .alloc_grant(alloc_grant),
    .cand_request(cand_request),
    .cand_accept(cand_accept),
    .clear_valid(clear_valid),
    .write_enable(write_enable),
    .lane_count(lane_count),
    .drop_count(drop_count),
    .free_any(free_any),
    .lowest_found(all_lowest.found)
);
