// Memory side of the migration engine.
// One request is granted per cycle among the table reads, copy writes and
// copy reads of all slots, and every grant reaches the memory queue two
// cycles later. A copy read asks the bank of its line in the cycle after the
// grant and is dropped when the bank's write-back buffer holds that line.
// Read data waits in the copy buffer RAM until the slot sends its write.
module akm_mig_copy
  import akm_pkg::*;
  import akm_mig_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [FRAME_W-1:0] remap_base,

    input logic [MIG_SLOTS-1:0][ PAGE_W-1:0] slot_page,
    input logic [MIG_SLOTS-1:0][FRAME_W-1:0] slot_frame,
    input logic [MIG_SLOTS-1:0]              slot_demote,

    input  logic [MIG_SLOTS-1:0] table_req,
    output logic [MIG_SLOTS-1:0] table_grant,

    input  logic [   MIG_SLOTS-1:0] table_read_hold,
    input  logic                    table_write_busy,
    input  logic [TABLE_LINE_W-1:0] table_write_line,
    output logic                    table_read_busy,
    output logic [TABLE_LINE_W-1:0] table_read_line,
    output logic                    table_read_start,
    output logic [TABLE_LINE_W-1:0] table_start_line,

    input  logic [OPS-1:0]                     issue_req,
    input  logic [OPS-1:0][LINE_IN_PAGE_W-1:0] issue_line,
    input  logic [OPS-1:0][      BUFFER_W-1:0] issue_buffer,
    output logic [OPS-1:0]                     issue_grant,
    input  logic [OPS-1:0]                     issue_raced,

    output logic [           OPS-1:0] query_done,
    output logic                      query_busy,
    output logic [LINE_IN_PAGE_W-1:0] query_line,
    output logic [      BUFFER_W-1:0] query_buffer,

    input  logic [OPS-1:0]                     write_req,
    input  logic [OPS-1:0][LINE_IN_PAGE_W-1:0] write_line,
    input  logic [OPS-1:0][      BUFFER_W-1:0] write_buffer,
    output logic [OPS-1:0]                     write_grant,

    output logic             [     MIG_SLOTS-1:0] table_rsp_valid,
    output logic             [           OPS-1:0] read_rsp_valid,
    output logic             [           OPS-1:0] write_rsp_valid,
    output logic                                  rsp_err,
    output akm_remap_entry_t                      rsp_entry,
    output logic             [      BUFFER_W-1:0] rsp_buffer,
    output logic             [LINE_IN_PAGE_W-1:0] rsp_line,

    output logic [NUM_BANKS-1:0]                  wbb_valid,
    output logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] wbb_line,
    input  logic [NUM_BANKS-1:0]                  wbb_busy,

    akm_mem_if.src mem
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned RAM_DEPTH = OPS * MIG_COPY_BUFFERS;
  localparam int unsigned RAM_ADDR_W = COPY_SLOT_W + BUFFER_W;
  localparam int unsigned HBM_LINE_W = FRAME_W + LINE_IN_PAGE_W;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES_PER_TABLE_LINE);
  localparam int unsigned TABLE_LOW = ENTRY_W + LINE_IN_PAGE_W;

  typedef enum logic [1:0] {
    KIND_TABLE = 2'd0,
    KIND_READ  = 2'd1,
    KIND_WRITE = 2'd2
  } akm_mig_kind_e;

  typedef struct packed {
    logic valid;
    akm_mig_kind_e kind;
    logic [MIG_SLOT_W-1:0] slot;
    logic [LINE_IN_PAGE_W-1:0] line;
    logic [BUFFER_W-1:0] buffer;
    logic [PAGE_W-1:0] page;
    logic [FRAME_W-1:0] frame;
    logic demote;
  } akm_mig_grant_t;

  typedef struct packed {
    logic valid;
    akm_mig_kind_e kind;
    logic [MIG_SLOT_W-1:0] slot;
    logic [LINE_IN_PAGE_W-1:0] line;
    logic [BUFFER_W-1:0] buffer;
    logic raced;
  } akm_mig_stage_t;

  logic table_busy;
  logic [MIG_SLOTS-1:0] table_ready;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic room;
  logic [OPS-1:0] write_pick;
  logic [OPS-1:0] issue_pick;
  logic [$clog2(OPS)-1:0] write_index;
  logic [$clog2(OPS)-1:0] issue_index;
  logic write_any;
  logic issue_any;
  logic table_any;
  logic [MIG_SLOT_W-1:0] table_index;
  logic grant_table;
  logic grant_write;
  logic grant_read;

  akm_mig_grant_t grant;
  akm_mig_grant_t first;
  akm_mig_stage_t second;
  akm_mem_req_t second_req;
  logic [BANK_W-1:0] second_bank;

  logic push_valid;
  logic queue_valid;
  // Only the checker reads it, because a grant is made only with room
  // verilator lint_off UNUSEDSIGNAL
  logic push_ready;
  // verilator lint_on UNUSEDSIGNAL
  akm_mem_req_t push_req;
  logic [DATA_W-1:0] ram_rdata;

  logic rsp_valid;
  akm_mem_rsp_t rsp;
  logic [COPY_SLOT_W-1:0] rsp_slot;
  logic [MIG_SLOT_W-1:0] rsp_table_slot;
  logic rsp_table;

  // Grant: table reads first, then writes to free buffers, then reads
  assign room = (32'(queue_count) + 32'(first.valid) + 32'(second.valid)) < QUEUE_DEPTH;

  // A table read waits while the engine's table write of the same line is
  // out, because the memory takes one access per line at a time, and while
  // a commit of its line waits, so that reads cannot starve the commit
  always_comb begin
    for (int index = 0; index < int'(MIG_SLOTS); index++) begin
      table_ready[index] = table_req[index] && !table_read_hold[index] && !(table_write_busy &&
          (table_line_of(slot_page[index]) == table_write_line));
    end
  end

  assign table_any   = |table_ready;
  assign table_index = first_slot(table_ready);

  assign grant_table = room && table_any && !table_busy;
  assign grant_write = room && !grant_table && write_any;
  assign grant_read  = room && !grant_table && !grant_write && issue_any;

  akm_rr_arb #(
      .N(OPS)
  ) u_write_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(write_req),
      .advance(grant_write),
      .grant(write_pick),
      .grant_idx(write_index),
      .grant_valid(write_any)
  );

  akm_rr_arb #(
      .N(OPS)
  ) u_issue_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(issue_req),
      .advance(grant_read),
      .grant(issue_pick),
      .grant_idx(issue_index),
      .grant_valid(issue_any)
  );

  always_comb begin
    table_grant = '0;
    table_grant[table_index] = grant_table;
    write_grant = grant_write ? write_pick : '0;
    issue_grant = grant_read ? issue_pick : '0;
  end

  always_comb begin
    grant = '0;
    grant.valid = grant_table || grant_write || grant_read;
    if (grant_table) begin
      grant.kind = KIND_TABLE;
      grant.slot = table_index;
    end else if (grant_write) begin
      grant.kind   = KIND_WRITE;
      grant.slot   = MIG_SLOT_W'(write_index);
      grant.line   = write_line[write_index];
      grant.buffer = write_buffer[write_index];
    end else begin
      grant.kind   = KIND_READ;
      grant.slot   = MIG_SLOT_W'(issue_index);
      grant.line   = issue_line[issue_index];
      grant.buffer = issue_buffer[issue_index];
    end
    grant.page   = slot_page[grant.slot];
    grant.frame  = slot_frame[grant.slot];
    grant.demote = slot_demote[grant.slot];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_busy <= 1'b0;
      table_read_line <= '0;
    end else if (grant_table) begin
      table_busy <= 1'b1;
      table_read_line <= table_start_line;
    end else if (rsp_valid && rsp_table) begin
      table_busy <= 1'b0;
    end
  end

  assign table_read_busy  = table_busy;
  assign table_read_start = grant_table;
  assign table_start_line = table_line_of(slot_page[table_index]);

  // First stage: bank query for reads, buffer read for writes
  always_comb begin
    wbb_valid = '0;
    wbb_line  = '0;
    for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
      wbb_line[bank] = {first.page, first.line};
      wbb_valid[bank] = first.valid && (first.kind == KIND_READ) &&
          (bank_of({first.page, first.line}) == BANK_W'(bank));
    end
  end

  function automatic logic [MEM_PORT_W-1:0] hbm_port(input logic [HBM_LINE_W-1:0] line);
    return MEM_PORT_W'(hbm_port_of(line));
  endfunction

  function automatic logic [MEM_PORT_W-1:0] ddr_port(input logic [LINE_ADDR_W-1:0] line);
    return MEM_PORT_W'(NUM_HBM_PORTS) + MEM_PORT_W'(ddr_port_of(line));
  endfunction

  // Source of a read and destination of a write
  always_ff @(posedge clk) begin
    logic [LINE_ADDR_W-1:0] flat_line;
    logic [HBM_LINE_W-1:0] frame_line;
    logic [HBM_LINE_W-1:0] table_line;
    logic to_hbm;

    if (!rst_n) begin
      first <= '0;
      second <= '0;
      second_req <= '0;
      second_bank <= '0;
    end else begin
      first <= grant;
      second <= '{
          valid: first.valid,
          kind: first.kind,
          slot: first.slot,
          line: first.line,
          buffer: first.buffer,
          raced: (first.kind == KIND_READ) && (issue_raced != '0)
      };
      flat_line = {first.page, first.line};
      frame_line = {first.frame, first.line};
      table_line = {
        remap_base + FRAME_W'(first.page[PAGE_W-1:TABLE_LOW]), first.page[TABLE_LOW-1:ENTRY_W]
      };
      to_hbm = (first.kind == KIND_READ) ? first.demote : !first.demote;
      second_bank <= bank_of(flat_line);
      second_req.write <= (first.kind == KIND_WRITE);
      second_req.strb <= '1;
      second_req.data <= '0;
      if (first.kind == KIND_TABLE) begin
        second_req.port <= hbm_port(table_line);
        second_req.addr <= MEM_ADDR_W'({table_line, LINE_OFFSET_W'(0)});
        if (first.slot == MIG_SLOT_W'(MIG_FLIP_SLOT)) begin
          second_req.tag <= MEM_TAG_W'((1 << TAG_TABLE_BIT) | (1 << TAG_FLIP_BIT));
        end else begin
          second_req.tag <= {
            first.slot[COPY_SLOT_W-1:0], 1'b1, (TAG_TABLE_BIT)'(0)
          };
        end
      end else begin
        if (to_hbm) begin
          second_req.port <= hbm_port(frame_line);
          second_req.addr <= MEM_ADDR_W'({frame_line, LINE_OFFSET_W'(0)});
        end else begin
          second_req.port <= ddr_port(flat_line);
          second_req.addr <= MEM_ADDR_W'({flat_line, LINE_OFFSET_W'(0)});
        end
        if (first.kind == KIND_WRITE) begin
          second_req.tag <= {first.slot[COPY_SLOT_W-1:0], first.line};
        end else begin
          second_req.tag <= {first.slot[COPY_SLOT_W-1:0], 1'b0, first.buffer, 1'b0};
        end
      end
    end
  end

  // Second stage: into the memory queue
  always_comb begin
    push_req = second_req;
    if (second.kind == KIND_WRITE) begin
      push_req.data = ram_rdata;
    end
  end

  // A read raced by a lane write is dropped here and returned to its slot
  // as held back
  assign push_valid = second.valid && !((second.kind == KIND_READ) && query_busy);

  always_comb begin
    query_done = '0;
    query_done[COPY_SLOT_W'(second.slot)] = second.valid && (second.kind == KIND_READ);
  end

  assign query_busy   = wbb_busy[second_bank] || second.raced;
  assign query_line   = second.line;
  assign query_buffer = second.buffer;

  akm_fifo #(
      .WIDTH($bits(akm_mem_req_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data(push_req),
      .pop_valid(queue_valid),
      .pop_ready(mem.req_ready),
      .pop_data(mem.req),
      .count(queue_count)
  );

  // The queue's count is unknown until the first reset edge
  assign mem.req_valid = queue_valid && rst_n;

  // Copy buffers of all slots. The read enable is gated in reset because
  // the stage register holds its power-up value until the first reset edge.
  akm_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(RAM_DEPTH)
  ) u_buffers (
      .clk(clk),
      .we(rsp_valid && !rsp.write && !rsp_table && (rsp.resp == AXI_RESP_OKAY)),
      .waddr(RAM_ADDR_W'({rsp_slot, rsp.tag[TAG_BUFFER_LSB+:BUFFER_W]})),
      .wdata(rsp.data),
      .re(rst_n && first.valid && (first.kind == KIND_WRITE)),
      .raddr(RAM_ADDR_W'({first.slot[COPY_SLOT_W-1:0], first.buffer})),
      .rdata(ram_rdata)
  );

  // Memory answers, one cycle after they arrive
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= mem.rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mem.rsp_valid) begin
      rsp <= mem.rsp;
    end
  end

  assign rsp_slot = rsp.tag[MEM_TAG_W-1:TAG_SLOT_LSB];
  assign rsp_table_slot = table_tag_slot(rsp.tag);
  assign rsp_table = !rsp.write && rsp.tag[TAG_TABLE_BIT];
  assign rsp_err = (rsp.resp != AXI_RESP_OKAY);
  assign rsp_buffer = rsp.tag[TAG_BUFFER_LSB+:BUFFER_W];
  assign rsp_line = rsp.tag[LINE_IN_PAGE_W-1:0];

  // Only table reads can belong to the flip slot
  always_comb begin
    logic [ENTRY_W-1:0] entry_index;
    table_rsp_valid = '0;
    table_rsp_valid[rsp_table_slot] = rsp_valid && rsp_table;
    for (int index = 0; index < int'(OPS); index++) begin
      read_rsp_valid[index] = rsp_valid && !rsp.write && !rsp_table &&
          (rsp_slot == COPY_SLOT_W'(index));
      write_rsp_valid[index] = rsp_valid && rsp.write && (rsp_slot == COPY_SLOT_W'(index));
    end
    entry_index = slot_page[rsp_table_slot][ENTRY_W-1:0];
    rsp_entry   = rsp.data[32*entry_index+:32];
  end

endmodule
