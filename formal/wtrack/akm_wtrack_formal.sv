// Formal harness for akm_ingress_wtrack: B order, response and delivery per AXI ID.
// One burst is tracked, any burst the solver picks at its AW. Its B must be
// the B of its ID that follows every earlier burst of that ID, must follow its
// last beat, must carry its worst response, and must leave within a bounded
// number of cycles. MAX_IN_FLIGHT limits the bursts in flight, Bs queued
// included.

module akm_wtrack_formal
  import akm_pkg::*;
#(
    parameter int unsigned FORMAL_IDS = 4,
    parameter int unsigned MAX_BEATS = 4,
    parameter int unsigned MAX_IN_FLIGHT = WR_SLOTS + 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                alloc,
    input logic [ AXI_ID_W-1:0]                alloc_id,
    input logic [  AXI_LEN_W:0]                alloc_beats,
    input logic                                alloc_decerr,
    input logic                                beat_drop,
    input logic [WR_SLOT_W-1:0]                beat_drop_slot,
    input logic [NUM_BANKS-1:0]                ack_valid,
    input logic [NUM_BANKS-1:0][WR_SLOT_W-1:0] ack_slot,
    input logic [NUM_BANKS-1:0]                ack_err,
    input logic                                b_ready,
    input logic                                tracked_pick
);

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned SLOT_LIMIT = (MAX_IN_FLIGHT < WR_SLOTS) ? MAX_IN_FLIGHT : WR_SLOTS;
  localparam int unsigned OWED_W = $clog2(MAX_BEATS + 1);
  localparam int unsigned COUNT_W = $clog2(MAX_IN_FLIGHT + 1);
  localparam int unsigned ID_INDEX_W = (FORMAL_IDS > 1) ? $clog2(FORMAL_IDS) : 1;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WAIT_LIMIT = SLOT_LIMIT + OUT_DEPTH + 1;
  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 1);

  logic free_any;
  logic [WR_SLOT_W-1:0] free_slot;
  logic b_valid;
  logic [AXI_ID_W-1:0] b_id;
  logic [1:0] b_resp;

  akm_ingress_wtrack u_wtrack (
      .clk(clk),
      .rst_n(rst_n),
      .free_any(free_any),
      .free_slot(free_slot),
      .alloc(alloc),
      .alloc_id(alloc_id),
      .alloc_beats(alloc_beats),
      .alloc_decerr(alloc_decerr),
      .beat_drop(beat_drop),
      .beat_drop_slot(beat_drop_slot),
      .ack_valid(ack_valid),
      .ack_slot(ack_slot),
      .ack_err(ack_err),
      .b_valid(b_valid),
      .b_ready(b_ready),
      .b_id(b_id),
      .b_resp(b_resp)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Beats owed per slot and bursts per ID, as the source sees them
  // Every ID also counts its AWs and its Bs modulo 2^COUNT_W. A burst is
  // known by its ID and its AW number, and its place in the order of its ID
  // is that number less the Bs of the ID so far.
  logic b_fire;
  logic [OWED_W-1:0] owed[WR_SLOTS];
  logic [OWED_W:0] done_beats[WR_SLOTS];
  logic [WR_SLOTS-1:0] slot_err;
  logic [COUNT_W-1:0] outstanding;
  logic [COUNT_W-1:0] id_count[FORMAL_IDS];
  logic [COUNT_W-1:0] b_number[FORMAL_IDS];
  logic [COUNT_W-1:0] aw_number[FORMAL_IDS];

  assign b_fire = b_valid && b_ready;

  always_comb begin
    for (int w = 0; w < WR_SLOTS; w++) begin
      done_beats[w] = '0;
      slot_err[w]   = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ack_valid[b] && (ack_slot[b] == WR_SLOT_W'(w))) begin
          done_beats[w] = done_beats[w] + 1'b1;
          slot_err[w]   = slot_err[w] || ack_err[b];
        end
      end
      if (beat_drop && (beat_drop_slot == WR_SLOT_W'(w))) begin
        done_beats[w] = done_beats[w] + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < FORMAL_IDS; i++) begin : g_aw_number
    assign aw_number[i] = b_number[i] + id_count[i];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WR_SLOTS; w++) begin
        owed[w] <= '0;
      end
      for (int i = 0; i < FORMAL_IDS; i++) begin
        id_count[i] <= '0;
        b_number[i] <= '0;
      end
      outstanding <= '0;
    end else begin
      for (int w = 0; w < WR_SLOTS; w++) begin
        if (alloc && (free_slot == WR_SLOT_W'(w))) begin
          owed[w] <= OWED_W'(alloc_beats);
        end else begin
          owed[w] <= owed[w] - OWED_W'(done_beats[w]);
        end
      end
      for (int i = 0; i < FORMAL_IDS; i++) begin
        id_count[i] <= id_count[i] + COUNT_W'(alloc && (alloc_id == AXI_ID_W'(i)))
            - COUNT_W'(b_fire && (b_id == AXI_ID_W'(i)));
        b_number[i] <= b_number[i] + COUNT_W'(b_fire && (b_id == AXI_ID_W'(i)));
      end
      outstanding <= outstanding + COUNT_W'(alloc) - COUNT_W'(b_fire);
    end
  end

  // Source behaviour: few IDs, bounded bursts, an AW only into a free slot,
  // a bounded number of bursts in flight, and no acknowledgement beyond the
  // beats owed. With fewer bursts in flight than slots only the lowest slots
  // are used, and saying so up front speeds up the solver.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      assume (!ack_valid[b] || (32'(ack_slot[b]) < SLOT_LIMIT));
    end
    assume (!beat_drop || (32'(beat_drop_slot) < SLOT_LIMIT));
    assume (32'(alloc_id) < FORMAL_IDS);
    assume (!alloc || ((alloc_beats != '0) && (32'(alloc_beats) <= MAX_BEATS)));
    if (rst_n) begin
      assume (!alloc || (free_any && (32'(outstanding) < MAX_IN_FLIGHT)));
      for (int w = 0; w < WR_SLOTS; w++) begin
        assume (32'(done_beats[w]) <= 32'(owed[w]));
      end
    end
  end

  // Tracked burst
  // The solver picks it at its AW with tracked_pick, so every burst of every
  // run can be the tracked one. We count the bursts of its ID ahead of it,
  // and its B is the B of that ID that comes when the count is zero. The slot
  // may be handed out again once the B is queued, so the harness follows the
  // slot only until the last beat is in.
  logic tracked_alloc;
  logic tracked_chosen;
  logic tracked_live;
  logic [AXI_ID_W-1:0] tracked_id;
  logic [WR_SLOT_W-1:0] tracked_slot;
  logic [COUNT_W-1:0] tracked_number;
  logic [OWED_W-1:0] tracked_owed;
  logic [1:0] tracked_resp;
  logic [COUNT_W-1:0] ahead;
  logic tracked_id_b;
  logic tracked_b;
  logic tracked_due;
  logic tracked_due_before;
  logic [WAIT_W-1:0] wait_cycles;

  assign tracked_alloc = alloc && tracked_pick && !tracked_chosen;
  assign tracked_id_b = b_fire && (b_id == tracked_id);
  assign tracked_b = tracked_live && tracked_id_b && (ahead == '0);
  assign tracked_due = tracked_live && (tracked_owed == '0) && (ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_chosen <= 1'b0;
      tracked_live <= 1'b0;
      tracked_id <= '0;
      tracked_slot <= '0;
      tracked_number <= '0;
      tracked_owed <= '0;
      tracked_resp <= AXI_RESP_OKAY;
      ahead <= '0;
      tracked_due_before <= 1'b0;
      wait_cycles <= '0;
    end else begin
      tracked_due_before <= tracked_due && !tracked_b;

      if (tracked_alloc) begin
        tracked_chosen <= 1'b1;
        tracked_live <= 1'b1;
        tracked_id <= alloc_id;
        tracked_slot <= free_slot;
        tracked_number <= aw_number[ID_INDEX_W'(alloc_id)];
        tracked_owed <= OWED_W'(alloc_beats);
        tracked_resp <= alloc_decerr ? AXI_RESP_DECERR : AXI_RESP_OKAY;
        ahead <= id_count[ID_INDEX_W'(alloc_id)] - COUNT_W'(b_fire && (b_id == alloc_id));
      end else if (tracked_live) begin
        if (tracked_owed != '0) begin
          tracked_owed <= tracked_owed - OWED_W'(done_beats[tracked_slot]);
          if (slot_err[tracked_slot] && (tracked_resp == AXI_RESP_OKAY)) begin
            tracked_resp <= AXI_RESP_SLVERR;
          end
        end
        if (tracked_b) begin
          tracked_live <= 1'b0;
        end else if (tracked_id_b) begin
          ahead <= ahead - 1'b1;
        end
      end

      if (!tracked_due || tracked_b) begin
        wait_cycles <= '0;
      end else if (b_ready) begin
        wait_cycles <= wait_cycles + 1'b1;
      end
    end
  end

  // Properties
  logic [WR_SLOTS-1:0] used;
  logic [WR_SLOTS-1:0] below_free;

  assign used = u_wtrack.used;
  assign below_free = (WR_SLOTS'(1) << free_slot) - 1'b1;

  always_comb begin
    if (rst_n) begin
      alloc_free_slot : assert (!alloc || (owed[free_slot] == '0));
      alloc_lowest_slot :
      assert (!alloc || (!used[free_slot] && ((used & below_free) == below_free)));
      b_has_burst :
      assert (!b_fire || ((32'(b_id) < FORMAL_IDS) && (id_count[ID_INDEX_W'(b_id)] != '0)));
      b_in_order : assert (!tracked_b || (tracked_owed == '0));
      b_resp_matches : assert (!tracked_b || (b_resp == tracked_resp));
      b_not_idle : assert (!(tracked_due && tracked_due_before) || b_valid);
      b_within_bound : assert (32'(wait_cycles) < WAIT_LIMIT);
    end
  end

  // Induction strengthening
  // Every burst in flight is either a B in the output queue or a used slot.
  // A used slot notes the AW number of its burst in a ghost register, and so
  // does every queued B. Each helper then looks at one slot, one link or one
  // pair of slots: the head and tail flags sit at the first and last place of
  // the ID, every link names the slot of the next AW number, and no two slots
  // of one ID hold one number. No helper follows a chain of links.
  localparam int unsigned OUT_W = AXI_ID_W + 2;
  localparam int unsigned POINTER_W = (OUT_DEPTH > 1) ? $clog2(OUT_DEPTH) : 1;

  logic [WR_SLOTS-1:0] head;
  logic [WR_SLOTS-1:0] tail;
  logic [WR_SLOT_W-1:0] next_link[WR_SLOTS];
  logic [AXI_ID_W-1:0] slot_id[WR_SLOTS];
  logic [AXI_LEN_W:0] remaining[WR_SLOTS];
  logic [1:0] slot_resp[WR_SLOTS];
  logic [COUNT_W-1:0] slot_number[WR_SLOTS];
  logic [COUNT_W-1:0] out_number_store[OUT_DEPTH];
  logic [OUT_COUNT_W-1:0] out_count;
  logic [POINTER_W-1:0] out_read;
  logic [POINTER_W-1:0] out_write;
  logic [OUT_W-1:0] out_storage[OUT_DEPTH];
  logic [AXI_ID_W-1:0] out_id[OUT_DEPTH];
  logic [1:0] out_resp[OUT_DEPTH];
  logic [COUNT_W-1:0] out_number[OUT_DEPTH];
  logic [OUT_DEPTH-1:0] out_held;
  logic pick;
  logic [WR_SLOT_W-1:0] pick_slot;
  logic [WR_SLOT_W-1:0] pick_pointer;

  assign head = u_wtrack.head;
  assign tail = u_wtrack.tail;
  assign out_count = u_wtrack.u_out.count;
  assign out_read = u_wtrack.u_out.read_pointer;
  assign out_write = u_wtrack.u_out.write_pointer;
  assign pick = u_wtrack.pick;
  assign pick_slot = u_wtrack.pick_slot;
  assign pick_pointer = u_wtrack.pick_pointer;

  // Copy the arrays entry by entry first, because a read of slot_next
  // addressed by another read of slot_next is taken for a logic loop
  for (genvar w = 0; w < WR_SLOTS; w++) begin : g_copy
    assign next_link[w] = u_wtrack.slot_next[w];
    assign slot_id[w] = u_wtrack.slot_id[w];
    assign remaining[w] = u_wtrack.remaining[w];
    assign slot_resp[w] = u_wtrack.slot_resp[w];
  end

  // AW numbers of the slots and of the queued Bs
  always_ff @(posedge clk) begin
    if (alloc) begin
      slot_number[free_slot] <= aw_number[ID_INDEX_W'(alloc_id)];
    end
    if (pick) begin
      out_number_store[out_write] <= slot_number[pick_slot];
    end
  end

  for (genvar k = 0; k < OUT_DEPTH; k++) begin : g_out_copy
    assign out_storage[k] = u_wtrack.u_out.storage[k];
    assign {out_id[k], out_resp[k]} = out_storage[POINTER_W'(out_read+POINTER_W'(k))];
    assign out_number[k] = out_number_store[POINTER_W'(out_read+POINTER_W'(k))];
    assign out_held[k] = (OUT_COUNT_W'(k) < out_count);
  end

  int unsigned used_total;

  always_comb begin
    used_total = 0;
    for (int w = 0; w < SLOT_LIMIT; w++) begin
      used_total += int'(used[w]);
    end
  end

  always_comb begin
    if (rst_n) begin
      out_pointers : assert (out_write == POINTER_W'(out_read + POINTER_W'(out_count)));
      out_count_in_range : assert (32'(out_count) <= OUT_DEPTH);
      in_flight_total : assert (used_total + 32'(out_count) == 32'(outstanding));
      unused_ids_idle : assert ((u_wtrack.id_busy >> FORMAL_IDS) == '0);
      in_flight_bound : assert (32'(outstanding) <= MAX_IN_FLIGHT);
      pointer_in_range : assert ((SLOT_LIMIT == WR_SLOTS) || (32'(pick_pointer) <= SLOT_LIMIT));
    end
  end

  // Queued Bs per ID
  logic [COUNT_W-1:0] queued[FORMAL_IDS];

  for (genvar i = 0; i < FORMAL_IDS; i++) begin : g_queued
    int unsigned queued_of_id;

    always_comb begin
      queued_of_id = 0;
      for (int k = 0; k < OUT_DEPTH; k++) begin
        queued_of_id += int'(out_held[k] && (out_id[k] == AXI_ID_W'(i)));
      end
    end

    assign queued[i] = COUNT_W'(queued_of_id);
  end

  // A queued B sits at the place given by the queued Bs of its ID before it
  for (genvar k = 0; k < OUT_DEPTH; k++) begin : g_out
    int unsigned same_ahead;
    logic [ID_INDEX_W-1:0] id_index;

    assign id_index = ID_INDEX_W'(out_id[k]);

    always_comb begin
      same_ahead = 0;
      for (int j = 0; j < k; j++) begin
        same_ahead += int'(out_id[j] == out_id[k]);
      end
    end

    always_comb begin
      if (rst_n && out_held[k]) begin
        out_id_in_range : assert (32'(out_id[k]) < FORMAL_IDS);
        out_at_place : assert (out_number[k] == b_number[id_index] + COUNT_W'(same_ahead));
      end
    end
  end

  // Slots the source can reach
  for (genvar w = SLOT_LIMIT; w < WR_SLOTS; w++) begin : g_high_slot
    always_comb begin
      if (rst_n) begin
        high_slot_unused : assert (!used[w] && (owed[w] == '0) && !head[w] && !tail[w]);
      end
    end
  end

  for (genvar w = 0; w < SLOT_LIMIT; w++) begin : g_slot
    logic [ID_INDEX_W-1:0] id_index;
    logic [COUNT_W-1:0] place;
    logic [WR_SLOT_W-1:0] link;

    assign id_index = ID_INDEX_W'(slot_id[w]);
    assign place = slot_number[w] - b_number[id_index];
    assign link = next_link[w];

    always_comb begin
      if (rst_n) begin
        free_slot_owes_nothing : assert (used[w] || (owed[w] == '0));
        free_slot_unlinked : assert (used[w] || (!head[w] && !tail[w]));
        if (used[w]) begin
          remaining_matches : assert (32'(remaining[w]) == 32'(owed[w]));
          slot_id_in_range : assert (32'(slot_id[w]) < FORMAL_IDS);
          place_after_queue : assert (place >= queued[id_index]);
          place_in_list : assert (place < id_count[id_index]);
          head_at_front : assert (head[w] == (place == queued[id_index]));
          tail_at_back : assert (tail[w] == (place == id_count[id_index] - 1'b1));
        end
        if (used[w] && !tail[w]) begin
          link_to_next : assert (used[link] && (slot_id[link] == slot_id[w])
              && (slot_number[link] == slot_number[w] + 1'b1));
        end
      end
    end

    for (genvar v = w + 1; v < SLOT_LIMIT; v++) begin : g_other
      always_comb begin
        if (rst_n && used[w] && used[v] && (slot_id[w] == slot_id[v])) begin
          numbers_distinct : assert (slot_number[w] != slot_number[v]);
        end
      end
    end
  end

  // IDs
  for (genvar i = 0; i < FORMAL_IDS; i++) begin : g_id
    int unsigned slots_of_id;
    logic [WR_SLOT_W-1:0] id_tail;

    assign id_tail = u_wtrack.id_tail[i];

    always_comb begin
      slots_of_id = 0;
      for (int w = 0; w < SLOT_LIMIT; w++) begin
        slots_of_id += int'(used[w] && (slot_id[w] == AXI_ID_W'(i)));
      end
    end

    always_comb begin
      if (rst_n) begin
        id_count_matches : assert (32'(id_count[i]) == slots_of_id + 32'(queued[i]));
        busy_iff_listed : assert (u_wtrack.id_busy[i] == (slots_of_id != 0));
        tail_named : assert (slots_of_id == 0 || (used[id_tail] && tail[id_tail]
            && (slot_id[id_tail] == AXI_ID_W'(i))));
      end
    end
  end

  // Where the tracked burst is
  logic [COUNT_W-1:0] tracked_queued;
  logic tracked_in_queue;
  logic [OUT_COUNT_W-1:0] tracked_queue_place;
  logic tracked_queue_found;
  logic [1:0] tracked_queue_resp;
  int unsigned slots_ahead;
  int unsigned to_go;

  assign tracked_queued = queued[ID_INDEX_W'(tracked_id)];
  assign tracked_in_queue = (ahead < tracked_queued);

  always_comb begin
    tracked_queue_found = 1'b0;
    tracked_queue_place = '0;
    tracked_queue_resp = AXI_RESP_OKAY;
    for (int k = 0; k < OUT_DEPTH; k++) begin
      if (out_held[k] && (out_id[k] == tracked_id) && (out_number[k] == tracked_number)) begin
        tracked_queue_found = 1'b1;
        tracked_queue_place = OUT_COUNT_W'(k);
        tracked_queue_resp = out_resp[k];
      end
    end
  end

  // Cycles with BREADY high that can pass before the tracked B. From the
  // queue it is its place there. From its slot, while it is due, the pick
  // goes round-robin and cannot pass it, so every pick ahead of it lies
  // between the pick pointer and its slot (slots_ahead), and it takes the
  // Bs already queued plus one cycle while the queue is still empty.
  assign slots_ahead = (pick_pointer <= tracked_slot) ? 32'(tracked_slot - pick_pointer)
      : 32'(tracked_slot) + SLOT_LIMIT - 32'(pick_pointer);

  always_comb begin
    if (tracked_in_queue) begin
      to_go = 32'(tracked_queue_place);
    end else begin
      to_go = 32'(out_count) + slots_ahead + 32'(out_count == '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      tracked_id_in_range : assert (!tracked_live || (32'(tracked_id) < FORMAL_IDS));
      tracked_ahead_in_range :
      assert (!tracked_live || (ahead < id_count[ID_INDEX_W'(tracked_id)]));
      tracked_ahead_number :
      assert (!tracked_live || (ahead == tracked_number - b_number[ID_INDEX_W'(tracked_id)]));
      tracked_live_chosen : assert (!tracked_live || tracked_chosen);
      if (tracked_live && tracked_in_queue) begin
        tracked_queue_done : assert (tracked_owed == '0);
        tracked_queue_entry : assert (tracked_queue_found && (tracked_queue_resp == tracked_resp));
      end
      if (tracked_live && !tracked_in_queue) begin
        tracked_slot_state : assert (used[tracked_slot] && (slot_id[tracked_slot] == tracked_id)
            && (slot_number[tracked_slot] == tracked_number)
            && (32'(remaining[tracked_slot]) == 32'(tracked_owed))
            && (slot_resp[tracked_slot] == tracked_resp));
      end
      wait_only_when_due : assert (tracked_due || (wait_cycles == '0));
      due_before_still_due : assert (!tracked_due_before || tracked_due);
      wait_measure : assert (!tracked_due || (32'(wait_cycles) + to_go <= SLOT_LIMIT + 1));
    end
  end

endmodule
