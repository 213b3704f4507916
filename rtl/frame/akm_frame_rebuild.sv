// Rebuild of the per-tenant counts after reset.
// Frame-table lines of the usable frames are read up to REBUILD_WINDOW ahead
// and their valid entries are checked in order against the remap table, one
// entry per cycle. A remap line read answers every following entry of the
// same remap line that is still waiting. An entry whose page maps to its
// frame is kept and counted, and the others of a line are cleared in one
// masked write. The free frames are then left to the frontier.
module akm_frame_rebuild
  import akm_pkg::*;
  import akm_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [      FRAME_W-1:0] frame_table_base,
    input logic [      FRAME_W-1:0] remap_base,
    input logic [      FRAME_W-1:0] frame_first,
    input logic [FRAME_COUNT_W-1:0] frame_count,

    output logic                 rebuild_start,
    output logic                 rebuild_done,
    output logic                 keep,
    output logic [ TENANT_W-1:0] keep_tenant,
    output logic [ENTRY_IDX_W:0] lost,

    // Memory client
    output logic                               req_valid,
    input  logic                               req_ready,
    output akm_frame_req_t                     req,
    input  logic                               answer_valid,
    input  logic           [REBUILD_CTX_W-1:0] answer_ctx,
    input  logic                               answer_err,
    input  logic           [       DATA_W-1:0] answer_data,
    input  logic           [   HBM_LINE_W-1:0] answer_line,

    output logic                  fault_valid,
    output logic [HBM_LINE_W-1:0] fault_line,

    // Remap unit's table write
    input  logic table_write_pending,
    output logic remap_reads_out
);

  typedef enum logic [1:0] {
    TABLE_EMPTY,
    TABLE_READ,
    TABLE_WAIT,
    TABLE_READY
  } akm_table_slot_e;

  typedef enum logic [1:0] {
    CHECK_READ,
    CHECK_OUT,
    CHECK_FOLLOW,
    CHECK_DONE
  } akm_check_e;

  // Context: kind in the top bits
  localparam logic [1:0] KIND_TABLE = 2'd0;
  localparam logic [1:0] KIND_REMAP = 2'd1;
  localparam logic [1:0] KIND_CLEAR = 2'd2;
  localparam int unsigned SEQ_W = REBUILD_WINDOW_W + 1;

  logic running;
  logic [FRAME_W-1:0] last_frame;
  logic [TABLE_LINE_W-1:0] first_line;
  logic [TABLE_LINE_W-1:0] last_line;

  // Frame-table window
  akm_table_slot_e [REBUILD_WINDOW-1:0] slot_state;
  logic [REBUILD_WINDOW-1:0][TABLE_LINE_W-1:0] slot_line;
  logic [REBUILD_WINDOW-1:0][ENTRIES_PER_TABLE_LINE-1:0] slot_todo;
  logic [REBUILD_WINDOW-1:0][ENTRIES_PER_TABLE_LINE-1:0] slot_orphan;
  logic [REBUILD_WINDOW-1:0][ENTRIES_PER_TABLE_LINE-1:0][TENANT_W-1:0] slot_tenant;
  logic [REBUILD_WINDOW-1:0][ENTRIES_PER_TABLE_LINE-1:0][PAGE_W-1:0] slot_page;
  logic [REBUILD_WINDOW-1:0] slot_expanded;
  logic [REBUILD_WINDOW-1:0] slot_open;
  logic [SEQ_W-1:0] issue_seq;
  logic [SEQ_W-1:0] head_seq;
  logic [TABLE_LINE_W:0] issue_line;
  logic [REBUILD_WINDOW_W-1:0] issue_slot;
  logic [REBUILD_WINDOW_W-1:0] head_slot;
  logic scan_left;

  // Entry checks in order
  akm_check_e [CHECK_DEPTH-1:0] check_state;
  logic [CHECK_DEPTH-1:0][REBUILD_WINDOW_W-1:0] check_slot;
  logic [CHECK_DEPTH-1:0][ENTRY_IDX_W-1:0] check_index;
  logic [CHECK_DEPTH-1:0][PAGE_W-1:0] check_page;
  logic [CHECK_DEPTH-1:0][CHECK_W-1:0] check_leader;
  logic [CHECK_DEPTH-1:0] check_last;
  logic [CHECK_DEPTH-1:0] check_err;
  logic [CHECK_DEPTH-1:0] check_answered;
  logic [CHECK_DEPTH-1:0] check_in_hbm;
  logic [CHECK_DEPTH-1:0][FRAME_W-1:0] check_frame;
  logic [CHECK_W:0] check_count;
  logic [CHECK_W-1:0] check_head;
  logic [CHECK_W-1:0] check_tail;
  logic [CHECK_W-1:0] read_ptr;
  logic read_pending;
  logic last_leader_open;
  logic [CHECK_W-1:0] last_leader;
  logic [REMAP_LINE_W-1:0] last_leader_line;

  // Expansion of the head slot
  logic expand;
  logic [ENTRY_IDX_W-1:0] expand_index;
  logic [ENTRIES_PER_TABLE_LINE-1:0] expand_rest;
  logic [PAGE_W-1:0] expand_page;
  logic expand_follow;
  logic head_empty_done;

  // Resolution at the ring head
  logic resolve;
  logic [REBUILD_WINDOW_W-1:0] resolve_slot;
  logic [FRAME_W-1:0] resolve_frame;
  logic resolve_keep;

  // Clear writes
  logic clear_pending;
  logic [REBUILD_WINDOW_W-1:0] clear_slot;
  logic [ENTRY_IDX_W:0] clear_size;
  logic [ENTRY_IDX_W+1:0] writes_out;

  logic send_clear;
  logic send_remap;
  logic send_retry;
  logic retry_found;
  logic [REBUILD_WINDOW_W-1:0] retry_slot;
  logic [CHECK_W:0] unread_count;
  logic send_table;
  logic sent;

  logic [1:0] answer_kind;
  logic [CHECK_W-1:0] answer_check;
  logic [REBUILD_WINDOW_W-1:0] answer_slot;

  function automatic logic [CTX_W-1:0] context_of(input logic [1:0] kind,
                                                  input logic [ENTRY_IDX_W:0] value);
    return CTX_W'({kind, value});
  endfunction

  assign first_line = frame_first[FRAME_W-1:ENTRY_IDX_W];
  assign last_line  = last_frame[FRAME_W-1:ENTRY_IDX_W];
  assign issue_slot = issue_seq[REBUILD_WINDOW_W-1:0];
  assign head_slot  = head_seq[REBUILD_WINDOW_W-1:0];
  assign scan_left  = (issue_line <= (TABLE_LINE_W + 1)'(last_line));

  always_ff @(posedge clk) begin
    last_frame <= FRAME_W'(FRAME_COUNT_W'(frame_first) + frame_count - 1'b1);
  end


  function automatic logic [ENTRIES_PER_TABLE_LINE-1:0] in_range(
      input logic [TABLE_LINE_W-1:0] line, input logic [TABLE_LINE_W-1:0] first,
      input logic [TABLE_LINE_W-1:0] last, input logic [ENTRY_IDX_W-1:0] first_index,
      input logic [ENTRY_IDX_W-1:0] last_index);
    logic [ENTRIES_PER_TABLE_LINE-1:0] mask;
    for (int index = 0; index < ENTRIES_PER_TABLE_LINE; index++) begin
      mask[index] = !((line == first) && (ENTRY_IDX_W'(index) < first_index))
          && !((line == last) && (ENTRY_IDX_W'(index) > last_index));
    end
    return mask;
  endfunction

  // Start and finish
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      rebuild_start <= 1'b0;
      rebuild_done <= 1'b0;
    end else begin
      rebuild_start <= !running;
      running <= 1'b1;
      if (running && !rebuild_start && !scan_left && (slot_open == '0) && (check_count == '0)
          && !clear_pending && (writes_out == '0)) begin
        rebuild_done <= 1'b1;
      end
    end
  end

  // Table reads, in line order
  always_comb begin
    for (int slot = 0; slot < REBUILD_WINDOW; slot++) begin
      slot_open[slot] = (slot_state[slot] != TABLE_EMPTY);
    end
  end

  assign answer_kind  = answer_ctx[REBUILD_CTX_W-1:REBUILD_CTX_W-2];
  assign answer_check = answer_ctx[CHECK_W-1:0];
  assign answer_slot  = answer_ctx[REBUILD_WINDOW_W-1:0];

  // Expansion: one valid entry of the head slot per cycle into the ring
  always_comb begin
    expand_index = '0;
    for (int index = ENTRIES_PER_TABLE_LINE - 1; index >= 0; index--) begin
      if (slot_todo[head_slot][index]) begin
        expand_index = ENTRY_IDX_W'(index);
      end
    end
    expand_rest = slot_todo[head_slot];
    expand_rest[expand_index] = 1'b0;
  end

  assign expand_page = slot_page[head_slot][expand_index];
  assign expand = (slot_state[head_slot] == TABLE_READY) && !slot_expanded[head_slot]
      && (slot_todo[head_slot] != '0) && (check_count != (CHECK_W + 1)'(CHECK_DEPTH)) && running;
  assign head_empty_done = (slot_state[head_slot] == TABLE_READY) && !slot_expanded[head_slot]
      && (slot_todo[head_slot] == '0);

  // A follower shares the read of the last leader while that is still out
  assign expand_follow = last_leader_open && (expand_page[PAGE_W-1:ENTRY_IDX_W] == last_leader_line)
      && ((check_state[last_leader] == CHECK_READ) || (check_state[last_leader] == CHECK_OUT))
      && !(answer_valid && (answer_kind == KIND_REMAP) && (answer_check == last_leader));

  // Resolution
  // The head leaves once the read pointer has passed it, and waits while a
  // clear write is still to go out
  assign resolve = (check_count != '0) && (check_state[check_head] == CHECK_DONE)
      && (unread_count != check_count) && !clear_pending;
  assign resolve_slot = check_slot[check_head];
  assign resolve_frame = {slot_line[resolve_slot], check_index[check_head]};
  // A remap read that failed counts the frame as held, so that a later free
  // of it finds its tenant counted
  assign resolve_keep = check_err[check_head]
      || (check_in_hbm[check_head] && (check_frame[check_head] == resolve_frame));

  assign keep = resolve && resolve_keep;
  assign keep_tenant = slot_tenant[resolve_slot][check_index[check_head]];

  // Requests: clears, then remap reads, then table reads
  always_comb begin
    read_pending = (unread_count != '0) && (check_state[read_ptr] == CHECK_READ);
    remap_reads_out = 1'b0;
    for (int check = 0; check < CHECK_DEPTH; check++) begin
      remap_reads_out = remap_reads_out || (check_state[check] == CHECK_OUT);
    end
  end

  assign send_clear = clear_pending;
  assign send_remap = !send_clear && read_pending && !table_write_pending;
  assign send_retry = !send_clear && !send_remap && retry_found;
  assign send_table = !send_clear && !send_remap && !retry_found && running && scan_left
      && (slot_state[issue_slot] == TABLE_EMPTY) && ((issue_seq - head_seq) < SEQ_W'(REBUILD_WINDOW));

  always_comb begin
    retry_found = 1'b0;
    retry_slot  = '0;
    for (int slot = REBUILD_WINDOW - 1; slot >= 0; slot--) begin
      if (slot_state[slot] == TABLE_READ) begin
        retry_found = 1'b1;
        retry_slot  = REBUILD_WINDOW_W'(slot);
      end
    end

    req_valid = 1'b0;
    req.write = 1'b0;
    req.line  = table_line_of(frame_table_base, issue_line[TABLE_LINE_W-1:0]);
    req.ctx   = context_of(KIND_TABLE, (ENTRY_IDX_W + 1)'(issue_slot));
    req.strb  = '0;
    req.data  = '0;
    if (send_clear) begin
      req_valid = 1'b1;
      req.write = 1'b1;
      req.line  = table_line_of(frame_table_base, slot_line[clear_slot]);
      req.ctx   = context_of(KIND_CLEAR, clear_size);
      for (int index = 0; index < ENTRIES_PER_TABLE_LINE; index++) begin
        if (slot_orphan[clear_slot][index]) begin
          req.strb[4*index+:4] = 4'hF;
        end
      end
    end else if (send_remap) begin
      req_valid = 1'b1;
      req.line  = remap_line_of(remap_base, check_page[read_ptr][PAGE_W-1:ENTRY_IDX_W]);
      req.ctx   = context_of(KIND_REMAP, (ENTRY_IDX_W + 1)'(read_ptr));
    end else if (send_retry) begin
      req_valid = 1'b1;
      req.line  = table_line_of(frame_table_base, slot_line[retry_slot]);
      req.ctx   = context_of(KIND_TABLE, (ENTRY_IDX_W + 1)'(retry_slot));
    end else if (send_table) begin
      req_valid = 1'b1;
      req.ctx   = context_of(KIND_TABLE, (ENTRY_IDX_W + 1)'(issue_slot));
    end
  end

  assign sent = req_valid && req_ready;

  // Window slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_state <= '{default: TABLE_EMPTY};
      slot_expanded <= '0;
      issue_seq <= '0;
      head_seq <= '0;
      issue_line <= (TABLE_LINE_W + 1)'(frame_first[FRAME_W-1:ENTRY_IDX_W]);
    end else begin
      for (int slot = 0; slot < REBUILD_WINDOW; slot++) begin
        logic table_answer;
        table_answer = answer_valid && (answer_kind == KIND_TABLE)
            && (answer_slot == REBUILD_WINDOW_W'(slot));
        if (sent && (send_table || send_retry)
            && (req.ctx[REBUILD_WINDOW_W-1:0] == REBUILD_WINDOW_W'(slot))) begin
          slot_state[slot] <= TABLE_WAIT;
          if (slot_state[slot] == TABLE_EMPTY) begin
            slot_line[slot] <= issue_line[TABLE_LINE_W-1:0];
          end
          slot_expanded[slot] <= 1'b0;
        end else if (table_answer) begin
          // A failed read is sent again
          slot_state[slot] <= answer_err ? TABLE_READ : TABLE_READY;
        end else if (send_clear && sent && (clear_slot == REBUILD_WINDOW_W'(slot))) begin
          slot_state[slot] <= TABLE_EMPTY;
        end else if (head_empty_done && (head_slot == REBUILD_WINDOW_W'(slot))) begin
          slot_state[slot] <= TABLE_EMPTY;
        end else if (resolve && check_last[check_head] && (resolve_slot == REBUILD_WINDOW_W'(slot))
            && !((slot_orphan[slot] != '0) || !resolve_keep)) begin
          slot_state[slot] <= TABLE_EMPTY;
        end
        if (expand && (head_slot == REBUILD_WINDOW_W'(slot)) && (expand_rest == '0)) begin
          slot_expanded[slot] <= 1'b1;
        end
      end

      if (send_table && sent) begin
        issue_seq  <= issue_seq + 1'b1;
        issue_line <= issue_line + 1'b1;
      end
      if (head_empty_done || (expand && (expand_rest == '0))) begin
        head_seq <= head_seq + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < REBUILD_WINDOW; slot++) begin
      if (answer_valid && (answer_kind == KIND_TABLE) && !answer_err
          && (answer_slot == REBUILD_WINDOW_W'(slot))) begin
        for (int index = 0; index < ENTRIES_PER_TABLE_LINE; index++) begin
          slot_tenant[slot][index] <= answer_data[ENTRY_BITS*index+PAGE_W+:TENANT_W];
          slot_page[slot][index]   <= answer_data[ENTRY_BITS*index+:PAGE_W];
        end
      end
    end
  end

  // Entries still to check and orphans found, per slot
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < REBUILD_WINDOW; slot++) begin
      if (answer_valid && (answer_kind == KIND_TABLE) && !answer_err
          && (answer_slot == REBUILD_WINDOW_W'(slot))) begin
        logic [ENTRIES_PER_TABLE_LINE-1:0] valid_entries;
        for (int index = 0; index < ENTRIES_PER_TABLE_LINE; index++) begin
          valid_entries[index] = answer_data[ENTRY_BITS*index+ENTRY_BITS-1];
        end
        slot_todo[slot] <= valid_entries & in_range(
            slot_line[slot],
            first_line,
            last_line,
            frame_first[ENTRY_IDX_W-1:0],
            last_frame[ENTRY_IDX_W-1:0]
        );
        slot_orphan[slot] <= '0;
      end else begin
        if (expand && (head_slot == REBUILD_WINDOW_W'(slot))) begin
          slot_todo[slot] <= expand_rest;
        end
        if (resolve && !resolve_keep && (resolve_slot == REBUILD_WINDOW_W'(slot))) begin
          slot_orphan[slot][check_index[check_head]] <= 1'b1;
        end
      end
    end
  end

  // Check ring
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_count <= '0;
      check_head <= '0;
      check_tail <= '0;
      read_ptr <= '0;
      unread_count <= '0;
      last_leader_open <= 1'b0;
    end else begin
      check_count <= check_count + (CHECK_W + 1)'(expand) - (CHECK_W + 1)'(resolve);
      if (expand) begin
        check_tail <= check_tail + 1'b1;
        if (!expand_follow) begin
          last_leader_open <= 1'b1;
          last_leader <= check_tail;
          last_leader_line <= expand_page[PAGE_W-1:ENTRY_IDX_W];
        end
      end
      if (resolve) begin
        check_head <= check_head + 1'b1;
      end
      // The read pointer passes followers and sent leaders in ring order
      if ((unread_count != '0) && ((check_state[read_ptr] != CHECK_READ) || (send_remap && sent)))
          begin
        read_ptr <= read_ptr + 1'b1;
        unread_count <= unread_count + (CHECK_W + 1)'(expand) - 1'b1;
      end else begin
        unread_count <= unread_count + (CHECK_W + 1)'(expand);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_state <= '{default: CHECK_DONE};
    end else begin
      for (int check = 0; check < CHECK_DEPTH; check++) begin
        if (expand && (check_tail == CHECK_W'(check))) begin
          check_state[check] <= expand_follow ? CHECK_FOLLOW : CHECK_READ;
        end else if (send_remap && sent && (read_ptr == CHECK_W'(check))) begin
          check_state[check] <= CHECK_OUT;
        end else if (check_answered[check]) begin
          check_state[check] <= CHECK_DONE;
        end
      end
    end
  end

  always_comb begin
    for (int check = 0; check < CHECK_DEPTH; check++) begin
      check_answered[check] = answer_valid && (answer_kind == KIND_REMAP)
          && (((check_state[check] == CHECK_OUT) && (answer_check == CHECK_W'(check)))
              || ((check_state[check] == CHECK_FOLLOW) && (check_leader[check] == answer_check)));
    end
  end

  always_ff @(posedge clk) begin
    for (int check = 0; check < CHECK_DEPTH; check++) begin
      logic pushed;
      pushed = expand && (check_tail == CHECK_W'(check));
      if (pushed) begin
        check_slot[check]   <= head_slot;
        check_index[check]  <= expand_index;
        check_page[check]   <= expand_page;
        check_leader[check] <= last_leader;
        check_last[check]   <= (expand_rest == '0);
      end else if (check_answered[check]) begin
        check_err[check] <= answer_err;
        check_in_hbm[check] <= answer_data[ENTRY_BITS*check_page[check][ENTRY_IDX_W-1:0]+FRAME_W];
        check_frame[check] <= answer_data[ENTRY_BITS*check_page[check][ENTRY_IDX_W-1:0]+:FRAME_W];
      end
    end
  end

  // Clear write of a finished line with orphans
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_pending <= 1'b0;
      writes_out <= '0;
      lost <= '0;
    end else begin
      lost <= '0;
      if (resolve && check_last[check_head]
          && ((slot_orphan[resolve_slot] != '0) || !resolve_keep)) begin
        clear_pending <= 1'b1;
        clear_slot <= resolve_slot;
      end else if (send_clear && sent) begin
        clear_pending <= 1'b0;
      end
      writes_out <= writes_out + (ENTRY_IDX_W + 2)'(send_clear && sent)
          - (ENTRY_IDX_W + 2)'(answer_valid && (answer_kind == KIND_CLEAR));
      if (answer_valid && (answer_kind == KIND_CLEAR) && answer_err) begin
        lost <= answer_ctx[ENTRY_IDX_W:0];
      end
    end
  end

  always_comb begin
    clear_size = '0;
    for (int index = 0; index < ENTRIES_PER_TABLE_LINE; index++) begin
      clear_size = clear_size + (ENTRY_IDX_W + 1)'(slot_orphan[clear_slot][index]);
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
