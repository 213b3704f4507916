// Write-combining cache of accessed-bitmap lines.
// Every lane report goes through its lane's deep queue, which holds the lane
// back before it fills. Each cycle the head of one queue is placed in one of
// eight on-chip lines together with the heads of the other queues that fall
// in the same line. A line is allocated on its first report, filled from
// memory while further bits gather, and written back whole after it has
// gained no new bit for QUIET_CYCLES or when its entry is wanted for another
// line. The CLOCK hand reads and clears bits of the line it pins here, once
// every report queued before the line was pinned has been placed, and a clear
// takes effect one cycle after the hand decides it.
module akm_frame_bitmap
  import akm_pkg::*;
  import akm_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [FRAME_W-1:0] bitmap_base,

    input  logic [NUM_BANKS-1:0]              lane_valid,
    output logic [NUM_BANKS-1:0]              lane_ready,
    input  logic [NUM_BANKS-1:0][FRAME_W-1:0] lane_frame,

    // CLOCK hand
    input  logic                              hand_want,
    input  logic [         BITMAP_LINE_W-1:0] hand_line,
    input  logic [               CHUNK_W-1:0] hand_chunk,
    output logic                              hand_ready,
    output logic [ENTRIES_PER_TABLE_LINE-1:0] hand_bits,
    input  logic                              hand_clear,
    input  logic [ENTRIES_PER_TABLE_LINE-1:0] hand_clear_mask,

    // Memory client
    output logic                            req_valid,
    input  logic                            req_ready,
    output akm_frame_req_t                  req,
    input  logic                            answer_valid,
    input  logic           [     CTX_W-1:0] answer_ctx,
    input  logic                            answer_err,
    input  logic           [    DATA_W-1:0] answer_data,
    input  logic           [HBM_LINE_W-1:0] answer_line,

    output logic                  fault_valid,
    output logic [HBM_LINE_W-1:0] fault_line
);

  localparam int unsigned CHUNKS = BITS_PER_LINE / ENTRIES_PER_TABLE_LINE;

  typedef enum logic [1:0] {
    LINE_INVALID,
    LINE_FILL,
    LINE_VALID
  } akm_bitmap_state_e;


  akm_bitmap_state_e [BITMAP_ENTRIES-1:0] state;
  logic [BITMAP_ENTRIES-1:0][BITMAP_LINE_W-1:0] tag;
  logic [BITMAP_ENTRIES-1:0][BITS_PER_LINE-1:0] bits;
  logic [BITMAP_ENTRIES-1:0][ENTRIES_PER_TABLE_LINE-1:0] chunk_bits;
  logic [BITMAP_ENTRIES-1:0] entry_valid;
  logic [BITMAP_ENTRIES-1:0] dirty;
  logic [BITMAP_ENTRIES-1:0] need_fill;
  logic [BITMAP_ENTRIES-1:0] need_write;
  logic [BITMAP_ENTRIES-1:0][QUIET_W-1:0] quiet;

  logic [NUM_BANKS-1:0] report_valid;
  logic [NUM_BANKS-1:0][FRAME_W-1:0] report_frame;
  logic [NUM_BANKS-1:0][FRAME_W-1:0] tail_frame;
  logic [NUM_BANKS-1:0] report_repeat;
  logic [NUM_BANKS-1:0] report_direct;
  logic [NUM_BANKS-1:0] report_push;
  logic [BITS_PER_LINE-1:0] direct_bits;

  logic [NUM_BANKS-1:0] queue_room;
  logic [NUM_BANKS-1:0][REPORT_COUNT_W-1:0] queue_count;
  logic [NUM_BANKS-1:0] head_valid;
  logic [NUM_BANKS-1:0][FRAME_W-1:0] head_frame;
  logic [NUM_BANKS-1:0] head_pop;
  logic [NUM_BANKS-1:0] head_same;
  logic [NUM_BANKS-1:0][REPORT_COUNT_W-1:0] owed;
  logic owed_clear;
  logic tracking;
  logic tracked_valid;
  logic [BITMAP_LINE_W-1:0] tracked_line;

  logic [BITMAP_ENTRIES-1:0] hand_match;
  logic hand_present;
  logic [BITMAP_ENTRY_W-1:0] hand_entry;
  logic [ENTRIES_PER_TABLE_LINE-1:0] hand_set;

  // Clear from the hand, one cycle behind its decision
  logic clear_valid;
  logic [BITMAP_ENTRY_W-1:0] clear_entry;
  logic [CHUNK_W-1:0] clear_chunk;
  logic [ENTRIES_PER_TABLE_LINE-1:0] clear_mask;

  // The winner's index is enough, every head of its line goes with it
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_BANKS-1:0] alloc_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [BANK_W-1:0] alloc_source;
  logic alloc_any;
  logic alloc_is_hand;
  logic [BITMAP_LINE_W-1:0] alloc_line;
  logic [BITMAP_ENTRIES-1:0] alloc_hit;
  logic [BITMAP_ENTRIES-1:0] entry_pinned;
  logic [BITMAP_ENTRIES-1:0] victim_ok;
  logic victim_found;
  logic [BITMAP_ENTRY_W-1:0] victim;
  logic [BITMAP_ENTRIES-1:0] flush_ok;
  logic flush_found;
  logic [BITMAP_ENTRY_W-1:0] flush_entry;
  logic alloc_done;
  logic alloc_set;
  logic alloc_new;
  logic [BITS_PER_LINE-1:0] place_bits;

  logic [BITMAP_ENTRIES-1:0] entry_place;
  logic [BITMAP_ENTRIES-1:0] entry_direct;
  logic [BITMAP_ENTRIES-1:0] entry_clear;
  logic [BITMAP_ENTRIES-1:0] entry_allocate;
  logic [BITMAP_ENTRIES-1:0] entry_fill;
  logic [BITMAP_ENTRIES-1:0] gained;
  logic [BITMAP_ENTRIES-1:0] fill_new;

  logic [BITMAP_ENTRIES-1:0] send_fill;
  logic [BITMAP_ENTRIES-1:0] send_write;
  logic send_found;
  logic send_is_fill;
  logic [BITMAP_ENTRY_W-1:0] send_entry;
  logic sent;

  logic answer_fill;
  logic [BITMAP_ENTRY_W-1:0] answer_entry;

  // One-hot of a bit in a line, as a chunk decode times a decode within the
  // chunk, which maps to fewer gates than a 512-bit shift
  function automatic logic [BITS_PER_LINE-1:0] bit_of(input logic [BIT_IDX_W-1:0] index);
    logic [CHUNKS-1:0] chunk_hot;
    logic [ENTRIES_PER_TABLE_LINE-1:0] low_hot;
    logic [BITS_PER_LINE-1:0] onehot;
    chunk_hot = CHUNKS'(1) << index[BIT_IDX_W-1:ENTRY_IDX_W];
    low_hot   = ENTRIES_PER_TABLE_LINE'(1) << index[ENTRY_IDX_W-1:0];
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      onehot[ENTRIES_PER_TABLE_LINE*chunk+:ENTRIES_PER_TABLE_LINE] = chunk_hot[chunk] ? low_hot : '0;
    end
    return onehot;
  endfunction

  function automatic logic [ENTRIES_PER_TABLE_LINE-1:0] chunk_bit_of(
      input logic [ENTRY_IDX_W-1:0] index);
    return ENTRIES_PER_TABLE_LINE'(1) << index;
  endfunction

  // Lane reports, registered
  // A report taken in this cycle is pushed in the next, so ready leaves room
  // for it and for the one already registered.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid <= '0;
      lane_ready   <= '0;
    end else begin
      report_valid <= lane_valid & lane_ready;
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        lane_ready[lane] <= ({1'b0, queue_count[lane]} + (REPORT_COUNT_W + 1)'(report_valid[lane]))
            < (REPORT_COUNT_W + 1)'(REPORT_DEPTH - 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    report_frame <= lane_frame;
  end

  // A report of the hand's line sets its bit at once, so the hand never
  // waits for reports that came after it pinned the line. A report of the
  // frame a lane queued last, while that report still waits, adds nothing,
  // because the queued one is placed after both accesses.
  always_comb begin
    direct_bits = '0;
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      report_direct[lane] = report_valid[lane] && hand_want && hand_present
          && (report_frame[lane][FRAME_W-1:BIT_IDX_W] == hand_line);
      report_repeat[lane] = (queue_count[lane] != '0) && (report_frame[lane] == tail_frame[lane]);
      report_push[lane] = report_valid[lane] && !report_direct[lane] && !report_repeat[lane];
      if (report_direct[lane]) begin
        direct_bits = direct_bits | bit_of(report_frame[lane][BIT_IDX_W-1:0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      if (report_push[lane] && queue_room[lane]) begin
        tail_frame[lane] <= report_frame[lane];
      end
    end
  end

  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_queue
    akm_frame_report_fifo u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(report_push[lane]),
        .push_ready(queue_room[lane]),
        .push_frame(report_frame[lane]),
        .pop_valid(head_valid[lane]),
        .pop_ready(head_pop[lane]),
        .pop_frame(head_frame[lane]),
        .count(queue_count[lane])
    );
  end

  always_comb begin
    for (int entry = 0; entry < BITMAP_ENTRIES; entry++) begin
      entry_valid[entry] = (state[entry] != LINE_INVALID);
    end
  end

  // Hand line
  always_comb begin
    hand_present = 1'b0;
    hand_entry   = '0;
    for (int entry = BITMAP_ENTRIES - 1; entry >= 0; entry--) begin
      hand_match[entry] = (state[entry] != LINE_INVALID) && (tag[entry] == hand_line);
      if (hand_match[entry]) begin
        hand_present = 1'b1;
        hand_entry   = BITMAP_ENTRY_W'(entry);
      end
    end
  end

  // Reports queued before the hand's line was pinned are placed before the
  // hand reads it. While no line is pinned, or the pinned line changes,
  // owed follows the queue counts, and after that it counts down the pops.
  assign tracking = hand_want && hand_present && tracked_valid && (tracked_line == hand_line);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
      tracked_valid <= 1'b0;
    end else begin
      tracked_valid <= hand_want && hand_present;
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        if (!tracking) begin
          owed[lane] <= queue_count[lane] + REPORT_COUNT_W'(report_push[lane] && queue_room[lane])
              - REPORT_COUNT_W'(head_pop[lane]);
        end else if (head_pop[lane] && (owed[lane] != '0)) begin
          owed[lane] <= owed[lane] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    tracked_line <= hand_line;
  end

  assign owed_clear = tracking && (owed == '0);
  assign hand_ready = hand_want && hand_present && (state[hand_entry] == LINE_VALID) && owed_clear;
  assign hand_bits  = chunk_bits[hand_entry];

  // A line with a clear still to apply stays pinned for that cycle
  always_comb begin
    for (int entry = 0; entry < BITMAP_ENTRIES; entry++) begin
      entry_pinned[entry] = (hand_want && hand_match[entry])
          || (clear_valid && (clear_entry == BITMAP_ENTRY_W'(entry)));
    end
  end

  // Allocation: the hand first, then the lane queues in turn
  assign alloc_is_hand = hand_want && !hand_present;

  akm_rr_arb #(
      .N(NUM_BANKS)
  ) u_alloc_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(alloc_is_hand ? '0 : head_valid),
      .advance(alloc_done),
      .grant(alloc_grant),
      .grant_idx(alloc_source),
      .grant_valid(alloc_any)
  );

  assign alloc_line = alloc_is_hand ? hand_line : head_frame[alloc_source][FRAME_W-1:BIT_IDX_W];

  // Heads of the same line go with the winner
  always_comb begin
    place_bits = '0;
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      head_same[lane] = head_valid[lane] && (head_frame[lane][FRAME_W-1:BIT_IDX_W] == alloc_line);
      if (head_same[lane]) begin
        place_bits = place_bits | bit_of(head_frame[lane][BIT_IDX_W-1:0]);
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < BITMAP_ENTRIES; entry++) begin
      alloc_hit[entry] = (state[entry] != LINE_INVALID) && (tag[entry] == alloc_line);
      victim_ok[entry] = (state[entry] == LINE_INVALID)
          || ((state[entry] == LINE_VALID) && !dirty[entry] && !need_write[entry]
              && !entry_pinned[entry]);
      flush_ok[entry] = (state[entry] == LINE_VALID) && dirty[entry] && !need_write[entry]
          && !entry_pinned[entry];
    end
  end

  always_comb begin
    victim_found = 1'b0;
    victim = '0;
    flush_found = 1'b0;
    flush_entry = '0;
    for (int entry = BITMAP_ENTRIES - 1; entry >= 0; entry--) begin
      if (victim_ok[entry]) begin
        victim_found = 1'b1;
        victim = BITMAP_ENTRY_W'(entry);
      end
      if (flush_ok[entry]) begin
        flush_found = 1'b1;
        flush_entry = BITMAP_ENTRY_W'(entry);
      end
    end
    // Prefer an empty entry
    for (int entry = BITMAP_ENTRIES - 1; entry >= 0; entry--) begin
      if (state[entry] == LINE_INVALID) begin
        victim = BITMAP_ENTRY_W'(entry);
      end
    end
  end

  assign alloc_set  = !alloc_is_hand && alloc_any && (alloc_hit != '0);
  assign alloc_new  = (alloc_is_hand || alloc_any) && (alloc_hit == '0) && victim_found;
  assign alloc_done = alloc_set || (alloc_new && !alloc_is_hand);

  assign head_pop   = (alloc_done && !alloc_is_hand) ? head_same : '0;

  // Hand clear
  // The clear is registered to keep the hand's line evaluation out of the
  // quiet counters' path. Reports that set a bit of the hand's chunk in the
  // deciding cycle win over the clear, so their bits leave the mask.
  always_comb begin
    hand_set = '0;
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      if (alloc_set && head_same[lane] && (alloc_line == hand_line)
          && (head_frame[lane][BIT_IDX_W-1:ENTRY_IDX_W] == hand_chunk)) begin
        hand_set = hand_set | chunk_bit_of(head_frame[lane][ENTRY_IDX_W-1:0]);
      end
      if (report_direct[lane] && (report_frame[lane][BIT_IDX_W-1:ENTRY_IDX_W] == hand_chunk)) begin
        hand_set = hand_set | chunk_bit_of(report_frame[lane][ENTRY_IDX_W-1:0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_valid <= 1'b0;
    end else begin
      clear_valid <= hand_clear && hand_ready;
    end
  end

  always_ff @(posedge clk) begin
    clear_entry <= hand_entry;
    clear_chunk <= hand_chunk;
    clear_mask  <= hand_clear_mask & ~hand_set;
  end

  // Lines
  for (genvar entry = 0; entry < BITMAP_ENTRIES; entry++) begin : g_line
    assign entry_allocate[entry] = alloc_new && (victim == BITMAP_ENTRY_W'(entry));
    assign entry_place[entry] = alloc_set && alloc_hit[entry];
    assign entry_direct[entry] = hand_want && hand_present
        && (hand_entry == BITMAP_ENTRY_W'(entry));
    assign entry_clear[entry] = clear_valid && (clear_entry == BITMAP_ENTRY_W'(entry));
    assign entry_fill[entry] = answer_fill && (answer_entry == BITMAP_ENTRY_W'(entry))
        && !answer_err;

    akm_frame_bitmap_line u_line (
        .clk(clk),
        .allocate(entry_allocate[entry]),
        .allocate_empty(alloc_is_hand),
        .place(entry_place[entry]),
        .place_bits(place_bits),
        .direct(entry_direct[entry]),
        .direct_bits(direct_bits),
        .clear(entry_clear[entry]),
        .clear_chunk(clear_chunk),
        .clear_mask(clear_mask),
        .fill(entry_fill[entry]),
        .fill_data(answer_data),
        .read_chunk(hand_chunk),
        .bits(bits[entry]),
        .chunk_bits(chunk_bits[entry]),
        .gained(gained[entry]),
        .fill_new(fill_new[entry])
    );
  end

  // Memory: fills first, then write-backs
  always_comb begin
    for (int entry = 0; entry < BITMAP_ENTRIES; entry++) begin
      send_fill[entry]  = need_fill[entry];
      send_write[entry] = need_write[entry];
    end
  end

  always_comb begin
    send_found   = 1'b0;
    send_is_fill = 1'b0;
    send_entry   = '0;
    for (int entry = BITMAP_ENTRIES - 1; entry >= 0; entry--) begin
      if (send_write[entry]) begin
        send_found = 1'b1;
        send_entry = BITMAP_ENTRY_W'(entry);
      end
    end
    for (int entry = BITMAP_ENTRIES - 1; entry >= 0; entry--) begin
      if (send_fill[entry]) begin
        send_found   = 1'b1;
        send_is_fill = 1'b1;
        send_entry   = BITMAP_ENTRY_W'(entry);
      end
    end
  end

  assign req_valid = send_found;
  assign req.write = !send_is_fill;
  assign req.line = bitmap_line_of(bitmap_base, tag[send_entry]);
  assign req.ctx = CTX_W'({send_is_fill, send_entry});
  assign req.strb = send_is_fill ? '0 : '1;
  assign req.data = bits[send_entry];
  assign sent = req_valid && req_ready;

  assign answer_fill = answer_valid && answer_ctx[BITMAP_ENTRY_W];
  assign answer_entry = answer_ctx[BITMAP_ENTRY_W-1:0];

  // Entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '{default: LINE_INVALID};
      dirty <= '0;
      need_fill <= '0;
      need_write <= '0;
      quiet <= '0;
    end else begin
      for (int entry = 0; entry < BITMAP_ENTRIES; entry++) begin
        logic allocated;
        logic filled;
        logic written;
        allocated = alloc_new && (victim == BITMAP_ENTRY_W'(entry));
        filled = answer_fill && (answer_entry == BITMAP_ENTRY_W'(entry));
        written = sent && !send_is_fill && (send_entry == BITMAP_ENTRY_W'(entry));

        if (allocated) begin
          state[entry] <= LINE_FILL;
          dirty[entry] <= 1'b0;
          need_fill[entry] <= 1'b1;
          need_write[entry] <= 1'b0;
          quiet[entry] <= '0;
        end else begin
          if (sent && send_is_fill && (send_entry == BITMAP_ENTRY_W'(entry))) begin
            need_fill[entry] <= 1'b0;
          end
          if (filled) begin
            state[entry] <= LINE_VALID;
            // A failed fill keeps the bits gathered so far and writes them
            // back whole, so the line in memory becomes known again
            dirty[entry] <= answer_err || fill_new[entry] || gained[entry];
          end else if (written) begin
            dirty[entry] <= gained[entry];
          end else if (gained[entry]) begin
            dirty[entry] <= 1'b1;
          end

          if (written) begin
            need_write[entry] <= 1'b0;
          end else if ((state[entry] == LINE_VALID) && dirty[entry] && !need_write[entry]
              && ((quiet[entry] == QUIET_W'(QUIET_CYCLES))
                  || (flush_found && (flush_entry == BITMAP_ENTRY_W'(entry))
                      && (alloc_is_hand || alloc_any) && (alloc_hit == '0)
                      && !victim_found))) begin
            need_write[entry] <= 1'b1;
          end

          if (gained[entry] || !dirty[entry]) begin
            quiet[entry] <= '0;
          end else if (quiet[entry] != QUIET_W'(QUIET_CYCLES)) begin
            quiet[entry] <= quiet[entry] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < BITMAP_ENTRIES; entry++) begin
      if (alloc_new && (victim == BITMAP_ENTRY_W'(entry))) begin
        tag[entry] <= alloc_line;
      end
    end
  end

  // Faults
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_valid <= 1'b0;
    end else begin
      fault_valid <= answer_valid && answer_err;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_valid) begin
      fault_line <= answer_line;
    end
  end

endmodule
