// Checker bound to the remap unit
module akm_remap_chk
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [REMAP_SUBBANKS-1:0] hit_valid,
    input akm_remap_lookup_t [REMAP_SUBBANKS-1:0] hit,
    input logic [NUM_BANKS-1:0][$clog2(REMAP_LANE_FIFO_DEPTH+1)-1:0] queue_count,
    input logic [NUM_BANKS-1:0] head_pop,
    input logic [NUM_BANKS-1:0] head_valid
);

  // Equal sub-bank latency gives each lane one hit per cycle at most
  for (genvar first = 0; first < REMAP_SUBBANKS; first++) begin : g_first
    for (genvar second = first + 1; second < REMAP_SUBBANKS; second++) begin : g_second
      one_hit_per_lane :
      assert property (@(posedge clk) disable iff (!rst_n)
          hit_valid[first] && hit_valid[second] |-> hit[first].lane != hit[second].lane)
      else
        $error(
            "%m: sub-banks %0d and %0d hit for lane %0d together", first, second, hit[first].lane
        );
    end
  end

  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_lane
    queue_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count[lane]) <= int'(REMAP_LANE_FIFO_DEPTH))
    else $error("%m: lane %0d queue holds %0d", lane, queue_count[lane]);

    pop_only_head :
    assert property (@(posedge clk) disable iff (!rst_n) head_pop[lane] |-> head_valid[lane])
    else $error("%m: lane %0d queue popped while empty", lane);
  end

endmodule

bind akm_remap akm_remap_chk u_akm_remap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .hit_valid(hit_valid),
    .hit(hit),
    .queue_count(queue_count),
    .head_pop(head_pop),
    .head_valid(head_valid)
);
