// Replay queue count and parked entries, bound into every akm_replay_queue
module akm_replay_queue_chk
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic          [REPLAY_ENTRIES-1:0] valid,
    input logic          [REPLAY_COUNT_W-1:0] free_count,
    input logic                               release_valid,
    input logic          [      REPLAY_W-1:0] release_idx,
    input akm_rq_state_e                      state        [REPLAY_ENTRIES],
    input akm_wait_e                          wait_kind    [REPLAY_ENTRIES],
    input logic                               flip_wake
);

  logic [REPLAY_ENTRIES-1:0] parked;

  always_comb begin
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      parked[i] = valid[i] && state[i] == RQ_WAIT && wait_kind[i] == WAIT_FLIP;
    end
  end

  // Every entry parked in the cycle of a wake is ready in the next one
  parked_released_by_wake :
  assert property (@(posedge clk) disable iff (!rst_n) flip_wake |=> (parked & $past(parked)) == '0)
  else $error("%m: parked replay entry not released by the wake");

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
    .release_idx(release_idx),
    .state(state),
    .wait_kind(wait_kind),
    .flip_wake(flip_wake)
);
