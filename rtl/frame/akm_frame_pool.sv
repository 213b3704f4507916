// Free frames: the prefetch FIFO, the free list in the frame table and the
// frontier, and the frame-table writes of takes and frees.
// The FIFO is refilled from the head of the list and, once the list is empty,
// from the frontier, which reads the frame table one line ahead and hands
// out every free entry of the line. Frames below the frontier that are freed
// join the list, and frames at or above it are written free and left for the
// frontier to find.
module akm_frame_pool
  import akm_pkg::*;
  import akm_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [      FRAME_W-1:0] frame_table_base,
    input logic [      FRAME_W-1:0] frame_first,
    input logic [FRAME_COUNT_W-1:0] frame_count,
    input logic                     rebuild_done,

    // Migration engine
    input  logic [NUM_TENANTS-1:0] avail,
    input  logic                   take_valid,
    input  logic [   TENANT_W-1:0] take_tenant,
    input  logic [     PAGE_W-1:0] take_page,
    output logic                   take_done,
    output logic                   take_err,
    output logic [    FRAME_W-1:0] take_frame,
    input  logic                   free_valid,
    output logic                   free_ready,
    input  logic [    FRAME_W-1:0] free_frame,
    input  logic [   TENANT_W-1:0] free_tenant,

    // Count changes
    output logic                     grant_open,
    output logic                     take_fire,
    output logic                     take_return,
    output logic [     TENANT_W-1:0] take_return_tenant,
    output logic                     release_valid,
    output logic [     TENANT_W-1:0] release_tenant,
    output logic                     freed,
    output logic [FRAME_COUNT_W-1:0] dropped,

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
    output logic [  TENANT_W-1:0] fault_tenant,
    output logic [HBM_LINE_W-1:0] fault_line
);

  localparam int unsigned FRONTIER_W = TABLE_LINE_W + 1;

  logic fifo_push;
  logic fifo_room;
  logic [FRAME_W-1:0] fifo_push_frame;
  logic fifo_valid;
  logic [FRAME_W-1:0] fifo_frame;
  // The FIFO count is not needed, because its push_ready says when it has room
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(FRAME_PREFETCH_DEPTH + 1)-1:0] fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  logic take_busy;
  logic take_sent;
  logic [TENANT_W-1:0] take_tenant_q;
  logic [PAGE_W-1:0] take_page_q;
  akm_frame_entry_t take_entry;

  logic free_accept;
  logic free_busy;
  logic free_sent;
  logic [FRAME_W-1:0] free_frame_q;
  logic [TENANT_W-1:0] free_tenant_q;
  logic free_to_list;
  logic free_behind_frontier;
  logic free_to_list_q;
  logic [FRAME_W-1:0] free_next_q;
  logic free_join_q;

  logic [FRAME_COUNT_W-1:0] list_count;
  logic [FRAME_W-1:0] list_head;
  logic [FRAME_W-1:0] list_next;
  logic list_next_known;
  logic list_read_busy;
  logic [FRAME_W-1:0] list_read_frame;
  logic list_pop;
  logic list_read;

  logic [FRONTIER_W-1:0] frontier_line;
  logic [TABLE_LINE_W-1:0] first_line;
  logic [FRAME_W-1:0] last_frame;
  logic [TABLE_LINE_W-1:0] last_line;
  logic frontier_left;
  logic frontier_busy;
  logic [ENTRIES_PER_TABLE_LINE-1:0] frontier_mask;
  logic [TABLE_LINE_W-1:0] frontier_buffer_line;
  logic [ENTRY_IDX_W-1:0] frontier_pick;
  logic frontier_push;
  logic frontier_read;
  logic [ENTRIES_PER_TABLE_LINE-1:0] frontier_in_range;
  logic [ENTRIES_PER_TABLE_LINE-1:0] frontier_free;

  logic take_answer;
  logic free_answer;
  logic list_answer;
  logic frontier_answer;
  logic [FRAME_W-1:0] answer_next;

  // Usable range
  always_ff @(posedge clk) begin
    last_frame <= FRAME_W'(FRAME_COUNT_W'(frame_first) + frame_count - 1'b1);
  end

  assign first_line = frame_first[FRAME_W-1:ENTRY_IDX_W];
  assign last_line = last_frame[FRAME_W-1:ENTRY_IDX_W];
  assign frontier_left = (frontier_line <= FRONTIER_W'(last_line));

  // Prefetch FIFO
  akm_fifo #(
      .WIDTH(FRAME_W),
      .DEPTH(FRAME_PREFETCH_DEPTH)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(fifo_push),
      .push_ready(fifo_room),
      .push_data(fifo_push_frame),
      .pop_valid(fifo_valid),
      .pop_ready(take_fire),
      .pop_data(fifo_frame),
      .count(fifo_count)
  );

  assign grant_open = rebuild_done && !take_busy && fifo_valid;
  assign take_fire = take_valid && grant_open && avail[take_tenant];

  // Memory answers by kind
  assign take_answer = answer_valid && (answer_ctx == POOL_TAKE);
  assign free_answer = answer_valid && (answer_ctx == POOL_FREE);
  assign list_answer = answer_valid && (answer_ctx == POOL_LIST);
  assign frontier_answer = answer_valid && (answer_ctx == POOL_FRONTIER);
  assign answer_next = answer_data[ENTRY_BITS*list_read_frame[ENTRY_IDX_W-1:0]+:FRAME_W];

  // Take
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_busy <= 1'b0;
      take_sent <= 1'b0;
    end else if (take_fire) begin
      take_busy <= 1'b1;
      take_sent <= 1'b0;
    end else if (take_answer) begin
      take_busy <= 1'b0;
    end else if (req_valid && req_ready && (req.ctx == POOL_TAKE)) begin
      take_sent <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_fire) begin
      take_frame <= fifo_frame;
      take_tenant_q <= take_tenant;
      take_page_q <= take_page;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_done <= 1'b0;
      take_err  <= 1'b0;
    end else begin
      take_done <= take_answer;
      take_err  <= take_answer && answer_err;
    end
  end

  assign take_return = take_answer && answer_err;
  assign take_return_tenant = take_tenant_q;

  assign take_entry.valid = 1'b1;
  assign take_entry.reserved = 1'b0;
  assign take_entry.tenant = take_tenant_q;
  assign take_entry.page = take_page_q;

  // Free. The frame counts for its tenant until the entry write is answered,
  // so a tenant never holds more frames than its quota while the old entry
  // is still valid in memory.
  assign free_ready = rebuild_done && !free_busy;
  assign free_accept = free_valid && free_ready;
  assign release_valid = free_answer;
  assign release_tenant = free_tenant_q;
  assign free_to_list = (FRONTIER_W'(free_frame_q[FRAME_W-1:ENTRY_IDX_W]) < frontier_line);

  // The list-or-frontier choice is made when the write is accepted, so it
  // waits while the frontier read of its line is out
  assign free_behind_frontier = frontier_busy
      && (FRONTIER_W'(free_frame_q[FRAME_W-1:ENTRY_IDX_W]) == frontier_line);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_busy <= 1'b0;
      free_sent <= 1'b0;
    end else if (free_accept) begin
      free_busy <= 1'b1;
      free_sent <= 1'b0;
    end else if (free_answer) begin
      free_busy <= 1'b0;
    end else if (req_valid && req_ready && (req.ctx == POOL_FREE)) begin
      free_sent <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (free_accept) begin
      free_frame_q  <= free_frame;
      free_tenant_q <= free_tenant;
    end
    if (req_valid && req_ready && (req.ctx == POOL_FREE)) begin
      free_to_list_q <= free_to_list;
      free_next_q <= list_head;
      free_join_q <= (list_count != '0);
    end
  end

  assign freed = free_answer && !answer_err;

  // Free list: the head pops once its link is known, and a push of a freed
  // frame waits for its B so that the list in memory is never broken
  assign list_pop = (list_count != '0) && !free_busy && fifo_room
      && ((list_count == FRAME_COUNT_W'(1)) || list_next_known);
  assign list_read = (list_count != '0) && !free_busy && fifo_room && !list_pop && !list_read_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_count <= '0;
      list_next_known <= 1'b0;
      list_read_busy <= 1'b0;
      dropped <= '0;
    end else begin
      dropped <= '0;
      if (freed && free_to_list_q) begin
        list_count <= list_count + 1'b1;
        list_head <= free_frame_q;
        list_next <= free_next_q;
        list_next_known <= free_join_q;
      end else if (list_pop) begin
        list_count <= list_count - 1'b1;
        list_head <= list_next;
        list_next_known <= 1'b0;
      end else if (list_answer && (list_read_frame == list_head)) begin
        // An unreadable link cuts the list after its head, and those frames
        // stay out of use until the next rebuild
        if (answer_err) begin
          list_count <= FRAME_COUNT_W'(1);
          dropped <= list_count - 1'b1;
        end else begin
          list_next <= answer_next;
          list_next_known <= 1'b1;
        end
      end
      if (req_valid && req_ready && (req.ctx == POOL_LIST)) begin
        list_read_busy  <= 1'b1;
        list_read_frame <= list_head;
      end else if (list_answer) begin
        list_read_busy <= 1'b0;
      end
    end
  end

  // Frontier
  always_comb begin
    for (int index = 0; index < ENTRIES_PER_TABLE_LINE; index++) begin
      frontier_in_range[index] = 1'b1;
      if ((frontier_line[TABLE_LINE_W-1:0] == first_line)
          && (ENTRY_IDX_W'(index) < frame_first[ENTRY_IDX_W-1:0])) begin
        frontier_in_range[index] = 1'b0;
      end
      if ((frontier_line[TABLE_LINE_W-1:0] == last_line)
          && (ENTRY_IDX_W'(index) > last_frame[ENTRY_IDX_W-1:0])) begin
        frontier_in_range[index] = 1'b0;
      end
      frontier_free[index] = !answer_data[ENTRY_BITS*index+ENTRY_BITS-1];
    end
  end

  always_comb begin
    frontier_pick = '0;
    for (int index = ENTRIES_PER_TABLE_LINE - 1; index >= 0; index--) begin
      if (frontier_mask[index]) begin
        frontier_pick = ENTRY_IDX_W'(index);
      end
    end
  end

  assign frontier_push = (frontier_mask != '0) && (list_count == '0) && fifo_room;
  assign frontier_read = (frontier_mask == '0) && (list_count == '0) && fifo_room
      && !frontier_busy && frontier_left && rebuild_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frontier_line <= FRONTIER_W'(first_line);
      frontier_busy <= 1'b0;
      frontier_mask <= '0;
    end else begin
      if (req_valid && req_ready && (req.ctx == POOL_FRONTIER)) begin
        frontier_busy <= 1'b1;
      end else if (frontier_answer) begin
        frontier_busy <= 1'b0;
      end
      // A failed read is tried again, and the line stays ahead of the
      // frontier meanwhile, so frees into it are still left for us
      if (frontier_answer && !answer_err) begin
        frontier_line <= frontier_line + 1'b1;
        frontier_buffer_line <= frontier_line[TABLE_LINE_W-1:0];
        frontier_mask <= frontier_free & frontier_in_range;
      end else if (frontier_push) begin
        frontier_mask[frontier_pick] <= 1'b0;
      end
    end
  end

  assign fifo_push = list_pop || frontier_push;
  assign fifo_push_frame = list_pop ? list_head : {frontier_buffer_line, frontier_pick};

  // Requests: take, free, list link, frontier line
  always_comb begin
    req_valid = 1'b0;
    req.write = 1'b0;
    req.line  = table_line_of(frame_table_base, frontier_line[TABLE_LINE_W-1:0]);
    req.ctx   = POOL_FRONTIER;
    req.strb  = '0;
    req.data  = '0;
    if (take_busy && !take_sent) begin
      req_valid = 1'b1;
      req.write = 1'b1;
      req.line  = table_line_of(frame_table_base, take_frame[FRAME_W-1:ENTRY_IDX_W]);
      req.ctx   = POOL_TAKE;
      req.strb  = entry_strobe(take_frame[ENTRY_IDX_W-1:0]);
      req.data  = {ENTRIES_PER_TABLE_LINE{take_entry}};
    end else if (free_busy && !free_sent && !free_behind_frontier) begin
      req_valid = 1'b1;
      req.write = 1'b1;
      req.line = table_line_of(frame_table_base, free_frame_q[FRAME_W-1:ENTRY_IDX_W]);
      req.ctx = POOL_FREE;
      req.strb = entry_strobe(free_frame_q[ENTRY_IDX_W-1:0]);
      req.data = free_to_list && (list_count != '0) ?
          {ENTRIES_PER_TABLE_LINE{link_entry(list_head)}} : '0;
    end else if (list_read) begin
      req_valid = 1'b1;
      req.line  = table_line_of(frame_table_base, list_head[FRAME_W-1:ENTRY_IDX_W]);
      req.ctx   = POOL_LIST;
    end else if (frontier_read) begin
      req_valid = 1'b1;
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
      fault_tenant <= take_answer ? take_tenant_q : '0;
      fault_line   <= answer_line;
    end
  end

endmodule
