// Open lookups of one lane in the remap unit, one slot per lookup tag.
// A slot is taken when the lane hands a lookup over, waits on a walk after a
// miss, and holds its entry once a hit or a walk has answered it. Ready slots
// drain to the lane one per cycle in round-robin order.
module akm_remap_slots
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   open_valid,
    input logic [REMAP_TAG_W-1:0] open_tag,

    input logic                              hit_valid,
    input logic            [REMAP_TAG_W-1:0] hit_tag,
    input akm_entry_kept_t                   hit_entry,

    input logic                   wait_valid,
    input logic [REMAP_TAG_W-1:0] wait_tag,
    input logic [     WALK_W-1:0] wait_walk,
    input logic [ENTRY_IDX_W-1:0] wait_index,

    input logic                                         capture_valid,
    input logic            [                WALK_W-1:0] capture_walk,
    input logic                                         capture_err,
    input akm_entry_kept_t [ENTRIES_PER_TABLE_LINE-1:0] capture_entries,

    output logic           rsp_valid,
    output akm_remap_rsp_t rsp
);

  localparam int unsigned WAIT_W = WALK_W + ENTRY_IDX_W;

  akm_slot_state_e [REMAP_LANE_SLOTS-1:0] slot_state;
  logic [REMAP_LANE_SLOTS-1:0] slot_err;
  akm_entry_kept_t [REMAP_LANE_SLOTS-1:0] slot_data;
  logic [REMAP_LANE_SLOTS-1:0][WALK_W-1:0] slot_walk;
  logic [REMAP_LANE_SLOTS-1:0][ENTRY_IDX_W-1:0] slot_index;

  logic [REMAP_LANE_SLOTS-1:0] slot_ready;
  logic [REMAP_LANE_SLOTS-1:0] answer_grant;
  logic [REMAP_TAG_W-1:0] answer_tag;
  logic answer_valid;

  if (WAIT_W > ENTRY_KEPT_W) begin : g_wait_fits
    $error("walk and index do not fit in a slot entry");
  end

  // A waiting slot keeps its walk and entry index where the entry will go
  always_comb begin
    for (int slot = 0; slot < REMAP_LANE_SLOTS; slot++) begin
      {slot_walk[slot], slot_index[slot]} = slot_data[slot][WAIT_W-1:0];
    end
  end

  // Answer pick
  always_comb begin
    for (int slot = 0; slot < REMAP_LANE_SLOTS; slot++) begin
      slot_ready[slot] = (slot_state[slot] == SLOT_READY);
    end
  end

  akm_rr_arb #(
      .N(REMAP_LANE_SLOTS)
  ) u_answer_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(slot_ready),
      .advance(1'b1),
      .grant(answer_grant),
      .grant_idx(answer_tag),
      .grant_valid(answer_valid)
  );

  // Slot states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < REMAP_LANE_SLOTS; slot++) begin
        slot_state[slot] <= SLOT_IDLE;
      end
    end else begin
      for (int slot = 0; slot < REMAP_LANE_SLOTS; slot++) begin
        if (answer_grant[slot]) begin
          slot_state[slot] <= SLOT_IDLE;
        end else if (open_valid && (open_tag == REMAP_TAG_W'(slot))) begin
          slot_state[slot] <= SLOT_PIPE;
        end else if (hit_valid && (hit_tag == REMAP_TAG_W'(slot))) begin
          slot_state[slot] <= SLOT_READY;
        end else if (wait_valid && (wait_tag == REMAP_TAG_W'(slot))) begin
          slot_state[slot] <= SLOT_WAIT;
        end else if (capture_valid && (slot_state[slot] == SLOT_WAIT)
            && (slot_walk[slot] == capture_walk)) begin
          slot_state[slot] <= SLOT_READY;
        end
      end
    end
  end

  // Slot contents
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < REMAP_LANE_SLOTS; slot++) begin
      if (hit_valid && (hit_tag == REMAP_TAG_W'(slot))) begin
        slot_err[slot]  <= 1'b0;
        slot_data[slot] <= hit_entry;
      end else if (wait_valid && (wait_tag == REMAP_TAG_W'(slot))) begin
        slot_data[slot] <= ENTRY_KEPT_W'({wait_walk, wait_index});
      end else if (capture_valid && (slot_state[slot] == SLOT_WAIT)
          && (slot_walk[slot] == capture_walk)) begin
        slot_err[slot]  <= capture_err;
        slot_data[slot] <= capture_err ? '0 : capture_entries[slot_index[slot]];
      end
    end
  end

  // Answer register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= answer_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_valid) begin
      rsp.tag   <= answer_tag;
      rsp.err   <= slot_err[answer_tag];
      rsp.entry <= entry_full(slot_data[answer_tag]);
    end
  end

endmodule
