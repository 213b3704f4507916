// Host park array occupancy and entry life, bound into every akm_bank_park
module akm_bank_park_chk
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic            [PARK_ENTRIES-1:0] valid,
    input akm_park_state_e                    state        [PARK_ENTRIES],
    input logic            [PARK_ENTRIES-1:0] bias_logged,
    input logic            [PARK_ENTRIES-1:0] failed,
    input logic                               free_any,
    input logic                               insert_valid,
    input logic                               keep_valid,
    input logic            [      PARK_W-1:0] keep_idx,
    input logic                               release_valid,
    input logic            [      PARK_W-1:0] release_idx,
    input logic                               offer_valid,
    input logic                               offer_take,
    input logic                               flip_wake
);

  // An op leaves S0 and decides in S3 three cycles later
  localparam int unsigned PIPE_DEPTH = 3;

  logic [PARK_ENTRIES-1:0] waiting;
  logic [PARK_ENTRIES-1:0] stuck;
  logic [PARK_ENTRIES-1:0] state_off;
  int unsigned issued_count;
  int unsigned issued_age[PARK_ENTRIES];

  always_comb begin
    issued_count = 0;
    for (int i = 0; i < PARK_ENTRIES; i++) begin
      waiting[i] = valid[i] && state[i] == PARK_WAIT;
      stuck[i] = issued_age[i] > PIPE_DEPTH;
      state_off[i] = valid[i] == (state[i] == PARK_IDLE) || (failed[i] && !bias_logged[i]);
      if (state[i] == PARK_ISSUED) begin
        issued_count++;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PARK_ENTRIES; i++) begin
      if (!rst_n || state[i] != PARK_ISSUED) begin
        issued_age[i] <= 0;
      end else begin
        issued_age[i] <= issued_age[i] + 1;
      end
    end
  end

  park_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid |-> free_any)
  else $error("%m: host request parked with the park array full");

  // Only the entry's own op frees it or parks it again, once per pass
  park_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> valid[release_idx] && state[release_idx] == PARK_ISSUED && !keep_valid)
  else $error("%m: park entry %0d freed while not in the pipeline", release_idx);

  park_kept_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      keep_valid |-> valid[keep_idx] && state[keep_idx] == PARK_ISSUED && !insert_valid)
  else $error("%m: park entry %0d parked again while not in the pipeline", keep_idx);

  park_issued_returns :
  assert property (@(posedge clk) disable iff (!rst_n) stuck == '0 && issued_count <= PIPE_DEPTH)
  else $error("%m: park entry left in the pipeline (%0d issued)", issued_count);

  park_take_of_offer :
  assert property (@(posedge clk) disable iff (!rst_n) offer_take |-> offer_valid)
  else $error("%m: park entry taken without an offer");

  park_state_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) state_off == '0)
  else $error("%m: park entry state disagrees with its valid or logged bit");

  // Every entry waiting in the cycle of a wake is ready in the next one
  park_released_by_wake :
  assert property (@(posedge clk) disable iff (!rst_n) flip_wake |=> (waiting & $past(
      waiting
  )) == '0)
  else $error("%m: park entry not released by the wake");

endmodule

bind akm_bank_park akm_bank_park_chk u_akm_bank_park_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid),
    .state(state),
    .bias_logged(bias_logged),
    .failed(failed),
    .free_any(free_any),
    .insert_valid(insert_valid),
    .keep_valid(keep_valid),
    .keep_idx(keep_idx),
    .release_valid(release_valid),
    .release_idx(release_idx),
    .offer_valid(offer_valid),
    .offer_take(offer_take),
    .flip_wake(flip_wake)
);
