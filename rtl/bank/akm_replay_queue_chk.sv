// Replay queue count, bound into every akm_replay_queue
module akm_replay_queue_chk
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [REPLAY_ENTRIES-1:0] valid,
    input logic [REPLAY_COUNT_W-1:0] free_count,
    input logic                      release_valid,
    input logic [      REPLAY_W-1:0] release_idx
);

  free_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(free_count) == REPLAY_ENTRIES - $countones(
      valid
  ))
  else $error("%m: free count %0d with %0d entries in use", free_count, $countones(valid));

  release_of_valid :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> valid[release_idx])
  else $error("%m: release of free entry %0d", release_idx);

endmodule

bind akm_replay_queue akm_replay_queue_chk u_akm_replay_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid),
    .free_count(free_count),
    .release_valid(release_valid),
    .release_idx(release_idx)
);
