// Checker bound to the lookup slots of every lane in the remap unit
module akm_remap_slots_chk
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   open_valid,
    input logic            [     REMAP_TAG_W-1:0] open_tag,
    input logic                                   hit_valid,
    input logic            [     REMAP_TAG_W-1:0] hit_tag,
    input logic                                   wait_valid,
    input logic            [     REMAP_TAG_W-1:0] wait_tag,
    input akm_slot_state_e [REMAP_LANE_SLOTS-1:0] slot_state
);

  // A lane never reuses a tag before its answer
  open_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid |-> slot_state[open_tag] == SLOT_IDLE)
  else $error("%m: lookup tag %0d reused while open", open_tag);

  hit_only_in_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_valid |-> slot_state[hit_tag] == SLOT_PIPE)
  else $error("%m: hit for slot %0d not in the pipeline", hit_tag);

  wait_only_in_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_valid |-> slot_state[wait_tag] == SLOT_PIPE)
  else $error("%m: walk wait for slot %0d not in the pipeline", wait_tag);

  hit_or_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(hit_valid && wait_valid && (hit_tag == wait_tag)))
  else $error("%m: slot %0d both hit and missed", hit_tag);

endmodule

bind akm_remap_slots akm_remap_slots_chk u_akm_remap_slots_chk (
    .clk(clk),
    .rst_n(rst_n),
    .open_valid(open_valid),
    .open_tag(open_tag),
    .hit_valid(hit_valid),
    .hit_tag(hit_tag),
    .wait_valid(wait_valid),
    .wait_tag(wait_tag),
    .slot_state(slot_state)
);
