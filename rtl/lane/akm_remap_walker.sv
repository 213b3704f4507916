// Table walker of the remap unit, with the table-write port.
// Misses from the sub-banks join a walk of their table line or open a new one
// (WALKS in flight), and each walk reads its 64-byte table line from HBM. The
// returned line answers every lookup waiting on it and is installed, one
// requested entry per sub-bank per cycle. A shootdown marks walks of its line
// stale, and a stale walk reads its line again instead of answering.
module akm_remap_walker
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [FRAME_W-1:0] remap_base,

    input  logic              [REMAP_SUBBANKS-1:0] miss_valid,
    output logic              [REMAP_SUBBANKS-1:0] miss_ready,
    input  akm_remap_lookup_t [REMAP_SUBBANKS-1:0] miss,

    output logic                   wait_valid,
    output logic [     BANK_W-1:0] wait_lane,
    output logic [REMAP_TAG_W-1:0] wait_tag,
    output logic [     WALK_W-1:0] wait_walk,
    output logic [ENTRY_IDX_W-1:0] wait_index,

    output logic                                         capture_valid,
    output logic            [                WALK_W-1:0] capture_walk,
    output logic                                         capture_err,
    output akm_entry_kept_t [ENTRIES_PER_TABLE_LINE-1:0] capture_entries,

    output logic            [REMAP_SUBBANKS-1:0]             install_valid,
    output logic            [REMAP_SUBBANKS-1:0][PAGE_W-1:0] install_page,
    output akm_entry_kept_t [REMAP_SUBBANKS-1:0]             install_entry,

    input logic              shoot_valid,
    input logic [PAGE_W-1:0] shoot_page,

    input  logic                          write_valid,
    output logic                          write_ready,
    input  logic             [PAGE_W-1:0] write_page,
    input  akm_remap_entry_t              write_entry,
    output logic                          write_done,
    output logic                          write_err,
    output logic                          write_pending,
    input  logic                          rebuild_reads_out,

    output logic         mem_req_valid,
    input  logic         mem_req_ready,
    output akm_mem_req_t mem_req,
    input  logic         mem_rsp_valid,
    input  akm_mem_rsp_t mem_rsp,

    output logic       fault_valid,
    output akm_fault_t fault
);

  localparam logic [MEM_TAG_W-1:0] WRITE_TAG = MEM_TAG_W'(1) << (MEM_TAG_W - 1);

  logic running;

  akm_walk_state_e [WALKS-1:0] walk_state;
  logic [WALKS-1:0][TABLE_LINE_W-1:0] walk_line;
  logic [WALKS-1:0][ENTRIES_PER_TABLE_LINE-1:0] walk_mask;
  logic [WALKS-1:0][ENTRY_IDX_W-1:0] walk_first;
  logic [WALKS-1:0] walk_stale;

  logic [REMAP_SUBBANKS-1:0] miss_grant;
  logic [REMAP_SUB_W-1:0] miss_pick;
  logic miss_any;
  akm_remap_lookup_t miss_head;
  logic [TABLE_LINE_W-1:0] miss_line;
  logic [ENTRY_IDX_W-1:0] miss_index;
  logic [WALKS-1:0] walk_match;
  logic match_found;
  logic [WALK_W-1:0] match_walk;
  logic free_found;
  logic [WALK_W-1:0] free_walk;
  logic miss_take;
  logic [WALK_W-1:0] take_walk;

  logic write_held;
  logic write_busy;
  logic [PAGE_W-1:0] write_held_page;
  akm_remap_entry_t write_held_entry;
  logic [TABLE_LINE_W-1:0] write_line;
  logic write_blocked;
  logic write_issue;
  logic [WALKS-1:0] walk_sendable;
  logic [WALKS-1:0] send_grant;
  logic [WALK_W-1:0] send_walk;
  logic send_any;
  logic send_issue;
  logic load_ok;
  logic [MEM_PORT_W-1:0] req_port;
  logic req_write;
  logic [MEM_ADDR_W-1:0] req_addr;
  logic [MEM_TAG_W-1:0] req_tag;
  logic [ENTRY_IDX_W-1:0] req_index;
  akm_remap_entry_t req_entry;

  logic rsp_valid;
  akm_mem_rsp_t rsp;
  logic [WALK_W-1:0] rsp_walk;
  logic rsp_read;
  logic rsp_stale;
  logic rsp_err;

  logic [TABLE_LINE_W-1:0] shoot_line;

  logic [TABLE_LINE_W-1:0] fill_line;
  logic [ENTRIES_PER_TABLE_LINE-1:0] fill_mask;
  akm_entry_kept_t [ENTRIES_PER_TABLE_LINE-1:0] fill_entries;
  logic fill_shot;
  logic [ENTRIES_PER_TABLE_LINE-1:0] fill_done;

  function automatic logic [MEM_ADDR_W-1:0] table_addr(input logic [FRAME_W-1:0] base,
                                                       input logic [TABLE_LINE_W-1:0] line);
    logic [FRAME_W-1:0] frame;
    frame = base + FRAME_W'(line[TABLE_LINE_W-1:LINE_IN_PAGE_W]);
    return MEM_ADDR_W'({frame, line[LINE_IN_PAGE_W-1:0], LINE_OFFSET_W'(0)});
  endfunction

  function automatic logic [MEM_PORT_W-1:0] table_port(input logic [FRAME_W-1:0] base,
                                                       input logic [TABLE_LINE_W-1:0] line);
    logic [FRAME_W-1:0] frame;
    frame = base + FRAME_W'(line[TABLE_LINE_W-1:LINE_IN_PAGE_W]);
    return MEM_PORT_W'(hbm_port_of({frame, line[LINE_IN_PAGE_W-1:0]}));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign shoot_line = table_line_of(shoot_page);

  // Memory answers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= mem_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_rsp_valid) begin
      rsp <= mem_rsp;
    end
  end

  assign rsp_read = rsp_valid && !rsp.write;
  assign rsp_walk = rsp.tag[WALK_W-1:0];
  assign rsp_err = (rsp.resp != AXI_RESP_OKAY);

  // A shootdown in this very cycle also counts, because its table write has
  // completed and the line we hold may predate it.
  assign rsp_stale = walk_stale[rsp_walk] || (shoot_valid && (walk_line[rsp_walk] == shoot_line));

  assign capture_valid = rsp_read && !rsp_stale;
  assign capture_walk = rsp_walk;
  assign capture_err = rsp_err;

  always_comb begin
    for (int index = 0; index < ENTRIES_PER_TABLE_LINE; index++) begin
      capture_entries[index] = rsp.data[index*ENTRY_BITS+:ENTRY_KEPT_W];
    end
  end

  // Miss intake
  akm_rr_arb #(
      .N(REMAP_SUBBANKS)
  ) u_miss_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(miss_valid),
      .advance(miss_take),
      .grant(miss_grant),
      .grant_idx(miss_pick),
      .grant_valid(miss_any)
  );

  assign miss_head  = miss[miss_pick];
  assign miss_line  = table_line_of(miss_head.page);
  assign miss_index = miss_head.page[ENTRY_IDX_W-1:0];

  // A walk that answers in this cycle is about to close, so a new miss for
  // its line opens a fresh walk rather than join it.
  always_comb begin
    for (int walk = 0; walk < WALKS; walk++) begin
      walk_match[walk] = (walk_state[walk] != WALK_IDLE) && (walk_line[walk] == miss_line)
          && !(capture_valid && (capture_walk == WALK_W'(walk)));
    end
  end

  always_comb begin
    match_found = 1'b0;
    match_walk  = '0;
    free_found  = 1'b0;
    free_walk   = '0;
    for (int walk = WALKS - 1; walk >= 0; walk--) begin
      if (walk_match[walk]) begin
        match_found = 1'b1;
        match_walk  = WALK_W'(walk);
      end
      if (walk_state[walk] == WALK_IDLE) begin
        free_found = 1'b1;
        free_walk  = WALK_W'(walk);
      end
    end
  end

  assign miss_take = miss_any && (match_found || free_found);
  assign take_walk = match_found ? match_walk : free_walk;
  assign miss_ready = miss_take ? miss_grant : '0;

  // The slot must be waiting before the next cycle, in which the walk it
  // joined may already answer.
  assign wait_valid = miss_take;
  assign wait_lane = miss_head.lane;
  assign wait_tag = miss_head.tag;
  assign wait_walk = take_walk;
  assign wait_index = miss_index;

  // Table write, one at a time. The frame allocator's rebuild reads remap
  // lines from its own memory source, so it sends no remap read while a write
  // is pending, and the write waits for the rebuild's reads already out.
  assign write_ready = running && !write_busy;
  assign write_pending = write_held || write_busy;
  assign write_line = table_line_of(write_held_page);

  always_comb begin
    write_blocked = 1'b0;
    for (int walk = 0; walk < WALKS; walk++) begin
      if ((walk_state[walk] == WALK_BUSY) && (walk_line[walk] == write_line)) begin
        write_blocked = 1'b1;
      end
    end
  end

  // Walk issue
  // A table line has one access in flight at most, so walks of the line
  // under a table write wait for its B.
  always_comb begin
    for (int walk = 0; walk < WALKS; walk++) begin
      walk_sendable[walk] = (walk_state[walk] == WALK_SEND)
          && !(write_busy && (walk_line[walk] == write_line));
    end
  end

  akm_rr_arb #(
      .N(WALKS)
  ) u_send_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(walk_sendable),
      .advance(send_issue),
      .grant(send_grant),
      .grant_idx(send_walk),
      .grant_valid(send_any)
  );

  assign load_ok = !mem_req_valid || mem_req_ready;
  assign write_issue = load_ok && write_held && !write_blocked && !rebuild_reads_out;
  assign send_issue = load_ok && !write_issue && send_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_req_valid <= 1'b0;
    end else if (load_ok) begin
      mem_req_valid <= write_issue || send_issue;
    end
  end

  // Only one entry and its index are held for a table write. The line's
  // strobes and data are built from them after the register.
  always_ff @(posedge clk) begin
    if (write_issue) begin
      req_port  <= table_port(remap_base, write_line);
      req_write <= 1'b1;
      req_addr  <= table_addr(remap_base, write_line);
      req_tag   <= WRITE_TAG;
      req_index <= write_held_page[ENTRY_IDX_W-1:0];
      req_entry <= write_held_entry;
    end else if (send_issue) begin
      req_port  <= table_port(remap_base, walk_line[send_walk]);
      req_write <= 1'b0;
      req_addr  <= table_addr(remap_base, walk_line[send_walk]);
      req_tag   <= MEM_TAG_W'(send_walk);
      req_index <= '0;
      req_entry <= '0;
    end
  end

  always_comb begin
    mem_req.port  = req_port;
    mem_req.write = req_write;
    mem_req.addr  = req_addr;
    mem_req.tag   = req_tag;
    mem_req.strb  = req_write ? (STRB_W'(4'hF) << (4 * req_index)) : '1;
    mem_req.data  = {ENTRIES_PER_TABLE_LINE{req_entry}};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_held <= 1'b0;
      write_busy <= 1'b0;
    end else begin
      if (write_valid && write_ready) begin
        write_held <= 1'b1;
        write_busy <= 1'b1;
      end else if (write_issue) begin
        write_held <= 1'b0;
      end
      if (rsp_valid && rsp.write) begin
        write_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid && write_ready) begin
      write_held_page  <= write_page;
      write_held_entry <= write_entry;
    end
  end

  assign write_done = rsp_valid && rsp.write;
  assign write_err  = rsp_err;

  // Walk table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int walk = 0; walk < WALKS; walk++) begin
        walk_state[walk] <= WALK_IDLE;
        walk_stale[walk] <= 1'b0;
      end
    end else begin
      for (int walk = 0; walk < WALKS; walk++) begin
        if (shoot_valid && (walk_state[walk] == WALK_BUSY) && (walk_line[walk] == shoot_line)) begin
          walk_stale[walk] <= 1'b1;
        end
        if (send_issue && send_grant[walk]) begin
          walk_state[walk] <= WALK_BUSY;
        end
        if (rsp_read && (rsp_walk == WALK_W'(walk))) begin
          walk_state[walk] <= rsp_stale ? WALK_SEND : WALK_IDLE;
          walk_stale[walk] <= 1'b0;
        end
        if (miss_take && !match_found && (free_walk == WALK_W'(walk))) begin
          walk_state[walk] <= WALK_SEND;
          walk_stale[walk] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int walk = 0; walk < WALKS; walk++) begin
      if (miss_take && (take_walk == WALK_W'(walk))) begin
        if (match_found) begin
          walk_mask[walk][miss_index] <= 1'b1;
        end else begin
          walk_line[walk]  <= miss_line;
          walk_first[walk] <= miss_index;
          walk_mask[walk]  <= ENTRIES_PER_TABLE_LINE'(1) << miss_index;
        end
      end
    end
  end

  // Install of the requested entries
  // A line keeps at most four entries in one sub-bank, one per set, and we
  // write one of them per sub-bank per cycle. A newer line replaces what is
  // left; that only costs a later miss.
  assign fill_shot = shoot_valid && (shoot_line == fill_line);

  always_comb begin
    fill_done = '0;
    for (int sub = 0; sub < REMAP_SUBBANKS; sub++) begin
      install_valid[sub] = 1'b0;
      install_page[sub]  = {fill_line, ENTRY_IDX_W'(0)};
      install_entry[sub] = '0;
      for (int set_part = REMAP_SUBBANKS - 1; set_part >= 0; set_part--) begin
        logic [ENTRY_IDX_W-1:0] index;
        index = {2'(set_part), 2'(sub) ^ fill_line[REMAP_SUB_W-1:0]};
        if (fill_mask[index]) begin
          install_valid[sub] = !fill_shot;
          install_page[sub]  = {fill_line, index};
          install_entry[sub] = fill_entries[index];
        end
      end
      for (int index = 0; index < ENTRIES_PER_TABLE_LINE; index++) begin
        if (install_valid[sub] && (install_page[sub][ENTRY_IDX_W-1:0] == ENTRY_IDX_W'(index))) begin
          fill_done[index] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_mask <= '0;
    end else if (capture_valid && !rsp_err) begin
      fill_mask <= walk_mask[rsp_walk];
    end else if (fill_shot) begin
      fill_mask <= '0;
    end else begin
      fill_mask <= fill_mask & ~fill_done;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid && !rsp_err) begin
      fill_line <= walk_line[rsp_walk];
      fill_entries <= capture_entries;
    end
  end

  // Walk errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_valid <= 1'b0;
    end else begin
      fault_valid <= capture_valid && rsp_err;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid && rsp_err) begin
      fault.kind   <= FLT_WALK_ERR;
      fault.source <= FSRC_REMAP;
      fault.tenant <= '0;
      fault.line   <= {walk_line[rsp_walk], walk_first[rsp_walk], LINE_IN_PAGE_W'(0)};
    end
  end

endmodule
