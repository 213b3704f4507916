// Write burst tracker of one device port.
// Every write burst holds one slot from its AW until its B. The slot counts
// the beats not yet acknowledged by a bank and keeps the worst response.
// Slots of one AXI ID are linked in AW order, and a finished list head is
// picked round-robin into a small B queue.
module akm_ingress_wtrack
  import akm_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // Slot allocation per burst
    output logic                                free_any,
    output logic [WR_SLOT_W-1:0]                free_slot,
    input  logic                                alloc,
    input  logic [ AXI_ID_W-1:0]                alloc_id,
    input  logic [  AXI_LEN_W:0]                alloc_beats,
    input  logic                                alloc_decerr,
    // Beats that never reach a bank
    input  logic                                beat_drop,
    input  logic [WR_SLOT_W-1:0]                beat_drop_slot,
    // Bank acknowledgements
    input  logic [NUM_BANKS-1:0]                ack_valid,
    input  logic [NUM_BANKS-1:0][WR_SLOT_W-1:0] ack_slot,
    input  logic [NUM_BANKS-1:0]                ack_err,
    // Write response channel
    output logic                                b_valid,
    input  logic                                b_ready,
    output logic [ AXI_ID_W-1:0]                b_id,
    output logic [          1:0]                b_resp
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned BEATS_W = AXI_LEN_W + 1;
  localparam int unsigned DROP_W = $clog2(NUM_BANKS + 2);

  logic [WR_SLOTS-1:0] used;
  logic [WR_SLOTS-1:0] head;
  logic [WR_SLOTS-1:0] tail;
  logic [BEATS_W-1:0] remaining[WR_SLOTS];
  logic [1:0] slot_resp[WR_SLOTS];
  logic [WR_SLOT_W-1:0] slot_next[WR_SLOTS];
  logic [AXI_ID_W-1:0] slot_id[WR_SLOTS];

  logic [NUM_IDS-1:0] id_busy;
  logic [WR_SLOT_W-1:0] id_tail[NUM_IDS];

  logic [WR_SLOTS-1:0] new_onehot;
  logic link;
  logic [WR_SLOT_W-1:0] old_tail;
  logic [WR_SLOTS-1:0] old_tail_onehot;

  logic [WR_SLOTS-1:0] finished;
  logic pick_found;
  logic [WR_SLOT_W-1:0] pick_slot;
  logic [WR_SLOT_W-1:0] pick_pointer;
  logic pick;
  logic [WR_SLOTS-1:0] pick_onehot;
  logic pick_is_tail;
  logic [AXI_ID_W-1:0] pick_id;
  logic [WR_SLOTS-1:0] promote_onehot;
  logic pick_empties_alloc_id;
  logic out_push_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count_unused;

  // First free slot
  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int i = int'(WR_SLOTS) - 1; i >= 0; i--) begin
      if (!used[i]) begin
        free_any  = 1'b1;
        free_slot = WR_SLOT_W'(i);
      end
    end
  end

  // Allocation and list append
  assign new_onehot = alloc ? (WR_SLOTS'(1) << free_slot) : '0;
  assign old_tail = id_tail[alloc_id];
  assign pick_empties_alloc_id = pick && pick_is_tail && (pick_id == alloc_id);
  assign link = alloc && id_busy[alloc_id] && !pick_empties_alloc_id;
  assign old_tail_onehot = link ? (WR_SLOTS'(1) << old_tail) : '0;

  // Finished list heads
  always_comb begin
    for (int unsigned w = 0; w < WR_SLOTS; w++) begin
      finished[w] = used[w] && head[w] && (remaining[w] == '0);
    end
  end

  akm_ingress_pick #(
      .N(WR_SLOTS)
  ) u_pick (
      .candidates(finished),
      .pointer(pick_pointer),
      .found(pick_found),
      .index(pick_slot)
  );

  assign pick = pick_found && out_push_ready;
  assign pick_onehot = pick ? (WR_SLOTS'(1) << pick_slot) : '0;
  assign pick_is_tail = tail[pick_slot];
  assign pick_id = slot_id[pick_slot];
  assign promote_onehot = (pick && !pick_is_tail) ? (WR_SLOTS'(1) << slot_next[pick_slot]) : '0;

  // Slot flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
      head <= '0;
      tail <= '0;
      id_busy <= '0;
      pick_pointer <= '0;
    end else begin
      used <= (used & ~pick_onehot) | new_onehot;
      head <= (head & ~pick_onehot) | promote_onehot | (link ? '0 : new_onehot);
      tail <= (tail & ~pick_onehot & ~old_tail_onehot) | new_onehot;
      if (pick) begin
        pick_pointer <= pick_slot + 1'b1;
        if (pick_is_tail) begin
          id_busy[pick_id] <= 1'b0;
        end
      end
      if (alloc) begin
        id_busy[alloc_id] <= 1'b1;
      end
    end
  end

  // Beat counts and worst response
  for (genvar w = 0; w < WR_SLOTS; w++) begin : g_count
    logic [DROP_W-1:0] done_beats;
    logic any_err;

    always_comb begin
      done_beats = '0;
      any_err = 1'b0;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (ack_valid[b] && (ack_slot[b] == WR_SLOT_W'(w))) begin
          done_beats = done_beats + 1'b1;
          any_err = any_err || ack_err[b];
        end
      end
      if (beat_drop && (beat_drop_slot == WR_SLOT_W'(w))) begin
        done_beats = done_beats + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (new_onehot[w]) begin
        remaining[w] <= alloc_beats;
        slot_resp[w] <= alloc_decerr ? AXI_RESP_DECERR : AXI_RESP_OKAY;
      end else begin
        remaining[w] <= remaining[w] - BEATS_W'(done_beats);
        if (any_err && (slot_resp[w] == AXI_RESP_OKAY)) begin
          slot_resp[w] <= AXI_RESP_SLVERR;
        end
      end
    end
  end

  // Slot contents
  always_ff @(posedge clk) begin
    if (alloc) begin
      slot_id[free_slot] <= alloc_id;
      id_tail[alloc_id]  <= free_slot;
    end
    if (link) begin
      slot_next[old_tail] <= free_slot;
    end
  end

  // Response queue
  akm_fifo #(
      .WIDTH(AXI_ID_W + 2),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(pick),
      .push_ready(out_push_ready),
      .push_data({pick_id, slot_resp[pick_slot]}),
      .pop_valid(b_valid),
      .pop_ready(b_ready),
      .pop_data({b_id, b_resp}),
      .count(out_count_unused)
  );

endmodule
