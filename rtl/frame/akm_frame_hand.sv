// CLOCK hand over the usable frames.
// While demotion is wanted the hand reads frame-table lines up to
// HAND_WINDOW ahead and evaluates one line of 16 frames per cycle against
// their accessed bits, which it reads and clears in the bitmap cache. The
// first cold frame of an eligible tenant is offered to the migration engine.
// A tenant at quota with a candidate waiting gets a sweep of its own frames,
// which ends at a victim or after one revolution with quota_drop.
module akm_frame_hand
  import akm_pkg::*;
  import akm_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [      FRAME_W-1:0]                    frame_table_base,
    input logic [      FRAME_W-1:0]                    frame_first,
    input logic [FRAME_COUNT_W-1:0]                    frame_count,
    input logic                                        demote_enable,
    input logic [FRAME_COUNT_W-1:0]                    free_watermark,
    input logic [  NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] frame_quota,
    input logic [  NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] frame_min,
    input logic                                        rebuild_done,
    input logic [FRAME_COUNT_W-1:0]                    free_frames,
    input logic [  NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] held,
    input logic                                        release_valid,
    input logic [     TENANT_W-1:0]                    release_tenant,

    // Migration engine
    output logic                   demote_valid,
    input  logic                   demote_ready,
    output logic [    FRAME_W-1:0] demote_frame,
    output logic [     PAGE_W-1:0] demote_page,
    output logic [   TENANT_W-1:0] demote_tenant,
    input  logic [NUM_TENANTS-1:0] quota_wait,
    input  logic [NUM_TENANTS-1:0] tokens_ok,
    output logic [NUM_TENANTS-1:0] quota_drop,

    // Bitmap cache
    output logic                              bitmap_want,
    output logic [         BITMAP_LINE_W-1:0] bitmap_line,
    output logic [               CHUNK_W-1:0] bitmap_chunk,
    input  logic                              bitmap_ready,
    input  logic [ENTRIES_PER_TABLE_LINE-1:0] bitmap_bits,
    output logic                              bitmap_clear,
    output logic [ENTRIES_PER_TABLE_LINE-1:0] bitmap_clear_mask,

    // Memory client
    output logic                            req_valid,
    input  logic                            req_ready,
    output akm_frame_req_t                  req,
    input  logic                            answer_valid,
    input  logic           [HAND_CTX_W-1:0] answer_ctx,
    input  logic                            answer_err,
    input  logic           [    DATA_W-1:0] answer_data,
    input  logic           [HBM_LINE_W-1:0] answer_line,

    output logic                  fault_valid,
    output logic [HBM_LINE_W-1:0] fault_line
);

  typedef enum logic [1:0] {
    SLOT_EMPTY,
    SLOT_WAIT,
    SLOT_READY,
    SLOT_STALE
  } akm_hand_slot_e;

  localparam int unsigned SEQ_W = HAND_WINDOW_W + 1;
  localparam int unsigned REST_W = 12;
  localparam int unsigned COOL_W = 3;

  // Sweep state
  logic active;
  logic quota_mode;
  logic [TENANT_W-1:0] quota_tenant;
  logic [TABLE_LINE_W:0] lines_left;
  logic [FRAME_W-1:0] hand_frame;
  logic [REST_W-1:0] rest;
  logic [COOL_W-1:0] cool;
  logic [NUM_TENANTS-1:0] waiting_free;
  logic [NUM_TENANTS-1:0] waiting_free_next;

  // Registered per-tenant and global conditions
  logic [NUM_TENANTS-1:0] tenant_ok;
  logic [NUM_TENANTS-1:0] quota_ask;
  logic low_free;
  logic [FRAME_W-1:0] first_frame;
  logic [FRAME_W-1:0] last_frame;
  logic [TABLE_LINE_W:0] total_lines;

  // Window of frame-table lines
  akm_hand_slot_e [HAND_WINDOW-1:0] slot_state;
  logic [HAND_WINDOW-1:0][ENTRIES_PER_TABLE_LINE-1:0] slot_valid;
  logic [HAND_WINDOW-1:0][ENTRIES_PER_TABLE_LINE-1:0][TENANT_W-1:0] slot_tenant;
  logic [HAND_WINDOW-1:0][ENTRIES_PER_TABLE_LINE-1:0][PAGE_W-1:0] slot_page;
  logic [SEQ_W-1:0] issue_seq;
  logic [SEQ_W-1:0] head_seq;
  logic [TABLE_LINE_W-1:0] issue_line;
  logic [HAND_WINDOW_W-1:0] issue_slot;
  logic [HAND_WINDOW_W-1:0] head_slot;
  logic issue;
  logic [HAND_WINDOW_W-1:0] answer_slot;

  logic [TABLE_LINE_W-1:0] first_line;
  logic [TABLE_LINE_W-1:0] last_line;
  logic [TABLE_LINE_W-1:0] head_line;
  logic [ENTRIES_PER_TABLE_LINE-1:0] in_range;
  logic [ENTRIES_PER_TABLE_LINE-1:0] considered;
  logic [ENTRIES_PER_TABLE_LINE-1:0] eligible;
  logic [ENTRIES_PER_TABLE_LINE-1:0] mine;
  logic victim_found;
  logic [ENTRY_IDX_W-1:0] victim;
  logic [ENTRIES_PER_TABLE_LINE-1:0] passed;
  logic evaluate;
  logic evaluated;
  logic [TABLE_LINE_W-1:0] evaluated_line;
  logic line_done;
  logic take_victim;
  logic revolution_done;
  logic start_quota;
  logic start_watermark;
  logic [TENANT_W-1:0] ask_tenant;
  logic drop_now;
  logic stop;
  logic offer_taken;
  logic offer_quota;
  logic withdraw;
  logic hand_error;
  logic restart;

  assign first_line  = first_frame[FRAME_W-1:ENTRY_IDX_W];
  assign last_line   = last_frame[FRAME_W-1:ENTRY_IDX_W];
  assign head_line   = hand_frame[FRAME_W-1:ENTRY_IDX_W];
  assign issue_slot  = issue_seq[HAND_WINDOW_W-1:0];
  assign head_slot   = head_seq[HAND_WINDOW_W-1:0];
  assign answer_slot = answer_ctx;

  // Conditions
  // The range is registered, so its compares start from flops. A change of
  // the range restarts the unit, so the copies are never a cycle stale in use.
  always_ff @(posedge clk) begin
    first_frame <= frame_first;
    last_frame <= FRAME_W'(FRAME_COUNT_W'(frame_first) + frame_count - 1'b1);
    total_lines <= (TABLE_LINE_W + 1)'(last_line) - (TABLE_LINE_W + 1)'(first_line) + 1'b1;
    low_free <= demote_enable && (free_frames < free_watermark);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      tenant_ok[tenant] <= (held[tenant] > frame_min[tenant]) && tokens_ok[tenant]
          && (!quota_mode || (quota_tenant == TENANT_W'(tenant)));
      quota_ask[tenant] <= quota_wait[tenant] && (held[tenant] >= frame_quota[tenant])
          && !waiting_free_next[tenant];
    end
  end

  always_comb begin
    ask_tenant = '0;
    for (int tenant = NUM_TENANTS - 1; tenant >= 0; tenant--) begin
      if (quota_ask[tenant]) begin
        ask_tenant = TENANT_W'(tenant);
      end
    end
  end

  // With demotion off no victim can come, so a waiting candidate is dropped
  // at once rather than left to wait for good. quota_ask is a cycle old, so
  // the drop also needs the tenant still waiting now (TIER_CTRL clears both
  // enables in one write, and quota_wait falls a cycle after DEMOTE_ENABLE).
  assign drop_now = !active && rebuild_done && (cool == '0) && (quota_ask != '0) && !demote_enable
      && quota_wait[ask_tenant];
  assign start_quota = !active && !demote_valid && rebuild_done && (cool == '0)
      && (quota_ask != '0) && demote_enable;
  assign start_watermark = !active && !demote_valid && rebuild_done && (rest == '0)
      && (quota_ask == '0) && low_free;

  // Line evaluation
  always_comb begin
    for (int index = 0; index < ENTRIES_PER_TABLE_LINE; index++) begin
      in_range[index] = 1'b1;
      if ((head_line == first_line) && (ENTRY_IDX_W'(index) < first_frame[ENTRY_IDX_W-1:0])) begin
        in_range[index] = 1'b0;
      end
      if ((head_line == last_line) && (ENTRY_IDX_W'(index) > last_frame[ENTRY_IDX_W-1:0])) begin
        in_range[index] = 1'b0;
      end
      considered[index] = in_range[index] && (ENTRY_IDX_W'(index) >= hand_frame[ENTRY_IDX_W-1:0]);
      eligible[index] = considered[index] && !bitmap_bits[index] && slot_valid[head_slot][index]
          && tenant_ok[slot_tenant[head_slot][index]];
      // A quota sweep touches the bits of its own tenant's frames only
      mine[index] = !quota_mode
          || (slot_valid[head_slot][index] && (slot_tenant[head_slot][index] == quota_tenant));
    end
  end

  always_comb begin
    victim_found = 1'b0;
    victim = '0;
    for (int index = ENTRIES_PER_TABLE_LINE - 1; index >= 0; index--) begin
      if (eligible[index]) begin
        victim_found = 1'b1;
        victim = ENTRY_IDX_W'(index);
      end
    end
    for (int index = 0; index < ENTRIES_PER_TABLE_LINE; index++) begin
      passed[index] = considered[index] && (!victim_found || (ENTRY_IDX_W'(index) < victim));
    end
  end

  // The bitmap cache applies a clear one cycle after it is decided, so a line
  // is not evaluated in the cycle right after its own evaluation. That only
  // happens when the usable frames fit in one table line.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evaluated <= 1'b0;
    end else begin
      evaluated <= evaluate;
    end
  end

  always_ff @(posedge clk) begin
    evaluated_line <= head_line;
  end

  assign hand_error = answer_valid && answer_err && (slot_state[answer_slot] == SLOT_WAIT);
  assign evaluate = active && !stop && !demote_valid && !hand_error
      && (slot_state[head_slot] == SLOT_READY) && bitmap_ready
      && !(evaluated && (evaluated_line == head_line));
  assign take_victim = evaluate && victim_found;
  assign line_done = evaluate && !victim_found;
  assign revolution_done = line_done && (lines_left == (TABLE_LINE_W + 1)'(1));

  assign bitmap_want = active;
  assign bitmap_line = hand_frame[FRAME_W-1:BIT_IDX_W];
  assign bitmap_chunk = hand_frame[BIT_IDX_W-1:ENTRY_IDX_W];
  assign bitmap_clear = evaluate;
  assign bitmap_clear_mask = bitmap_bits & passed & mine;

  // A sweep stops when its reason is gone
  assign stop = active && (quota_mode ? (!quota_wait[quota_tenant] || !demote_enable) : !low_free);
  assign offer_taken = demote_valid && demote_ready;

  // A quota offer that waits for the demotion slot goes when its reason goes
  assign withdraw = demote_valid && !demote_ready && offer_quota
      && (!quota_wait[demote_tenant] || !demote_enable);

  // Sweep control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      quota_mode <= 1'b0;
      quota_tenant <= '0;
      lines_left <= '0;
      hand_frame <= frame_first;
      rest <= '0;
      cool <= '0;
      quota_drop <= '0;
      demote_valid <= 1'b0;
      offer_quota <= 1'b0;
    end else begin
      quota_drop <= '0;
      if (cool != '0) begin
        cool <= cool - 1'b1;
      end
      if (rest != '0) begin
        rest <= rest - 1'b1;
      end

      if (drop_now) begin
        quota_drop[ask_tenant] <= 1'b1;
        cool <= '1;
      end else if (start_quota || start_watermark) begin
        active <= 1'b1;
        quota_mode <= start_quota;
        quota_tenant <= ask_tenant;
        lines_left <= total_lines + 1'b1;
      end else if (stop || offer_taken) begin
        active <= 1'b0;
      end

      if (offer_taken || withdraw) begin
        demote_valid <= 1'b0;
      end else if (take_victim) begin
        demote_valid  <= 1'b1;
        offer_quota   <= quota_mode;
        demote_frame  <= {head_line, victim};
        demote_page   <= slot_page[head_slot][victim];
        demote_tenant <= slot_tenant[head_slot][victim];
      end

      if (take_victim) begin
        hand_frame <= ({head_line, victim} == last_frame)
            ? first_frame : {head_line, victim} + 1'b1;
      end else if (line_done) begin
        hand_frame <= (head_line == last_line) ? first_frame : {head_line + 1'b1, ENTRY_IDX_W'(0)};
        lines_left <= lines_left - 1'b1;
      end

      // One revolution without a victim ends the sweep
      if (revolution_done) begin
        active <= 1'b0;
        if (quota_mode) begin
          quota_drop[quota_tenant] <= 1'b1;
          cool <= '1;
        end else begin
          rest <= '1;
        end
      end
    end
  end

  // Tenants whose quota victim is on its way out. quota_ask is registered
  // from the next value, so that no sweep starts in the cycle after a victim
  // is taken and finds a second victim of the same tenant.
  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      waiting_free_next[tenant] = waiting_free[tenant];
      if (offer_taken && quota_mode && (demote_tenant == TENANT_W'(tenant))) begin
        waiting_free_next[tenant] = 1'b1;
      end else if (!quota_wait[tenant] || (release_valid && (release_tenant == TENANT_W'(tenant)))
          || (demote_ready && !demote_valid)) begin
        waiting_free_next[tenant] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_free <= '0;
    end else begin
      waiting_free <= waiting_free_next;
    end
  end

  // Window: reads go out ahead of the line being evaluated, and a restart
  // marks the reads still out as stale. A failed read restarts the window
  // from the line being evaluated.
  assign restart = !active || stop || take_victim || demote_valid || hand_error;
  assign issue = active && !restart && (slot_state[issue_slot] == SLOT_EMPTY)
      && ((issue_seq - head_seq) < SEQ_W'(HAND_WINDOW));

  assign req_valid = issue;
  assign req.write = 1'b0;
  assign req.line = table_line_of(frame_table_base, issue_line);
  assign req.ctx = CTX_W'(issue_slot);
  assign req.strb = '0;
  assign req.data = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_state <= '{default: SLOT_EMPTY};
      issue_seq  <= '0;
      head_seq   <= '0;
      issue_line <= '0;
    end else begin
      for (int slot = 0; slot < HAND_WINDOW; slot++) begin
        logic answered;
        answered = answer_valid && (answer_slot == HAND_WINDOW_W'(slot));
        if (restart) begin
          if ((slot_state[slot] == SLOT_WAIT) && !answered) begin
            slot_state[slot] <= SLOT_STALE;
          end else if (!((slot_state[slot] == SLOT_STALE) && !answered)) begin
            slot_state[slot] <= SLOT_EMPTY;
          end
        end else if (issue && req_ready && (issue_slot == HAND_WINDOW_W'(slot))) begin
          slot_state[slot] <= SLOT_WAIT;
        end else if (answered) begin
          if (slot_state[slot] == SLOT_STALE) begin
            slot_state[slot] <= SLOT_EMPTY;
          end else begin
            slot_state[slot] <= SLOT_READY;
          end
        end else if (line_done && (head_slot == HAND_WINDOW_W'(slot))) begin
          slot_state[slot] <= SLOT_EMPTY;
        end
      end

      if (restart) begin
        issue_seq  <= head_seq;
        issue_line <= head_line;
      end else begin
        if (issue && req_ready) begin
          issue_seq  <= issue_seq + 1'b1;
          issue_line <= issue_line_after(issue_line);
        end
        if (line_done) begin
          head_seq <= head_seq + 1'b1;
        end
      end
    end
  end

  function automatic logic [TABLE_LINE_W-1:0] issue_line_after(input logic [TABLE_LINE_W-1:0] line);
    return (line == last_line) ? first_line : line + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < HAND_WINDOW; slot++) begin
      if (answer_valid && (answer_slot == HAND_WINDOW_W'(slot))) begin
        for (int index = 0; index < ENTRIES_PER_TABLE_LINE; index++) begin
          slot_valid[slot][index]  <= answer_data[ENTRY_BITS*index+ENTRY_BITS-1];
          slot_tenant[slot][index] <= answer_data[ENTRY_BITS*index+PAGE_W+:TENANT_W];
          slot_page[slot][index]   <= answer_data[ENTRY_BITS*index+:PAGE_W];
        end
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
