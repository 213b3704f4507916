// Request crossbar from the device ports, the host agent and the probe source
// into the four banks.
// Every (port, bank) pair has a queue of request headers, and each port keeps
// its write data once, in a 1R1W buffer whose slot number travels with the
// header. Each bank picks one request per cycle round-robin over its four port
// queues and its own host and probe queues, skipping port heads of tenants
// that the bank holds and everything but probes while the bank has room only
// for probes, and a write wins only if it also gets its port's buffer read
// for that cycle. The buffer output goes straight
// to the bank and is copied into the bank's output register only if the bank
// stalls.
module akm_req_xbar
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    akm_line_req_if.dst port_req[NUM_DEV_PORTS],
    akm_line_req_if.dst host_req[NUM_BANKS],
    akm_line_req_if.dst probe_req[NUM_BANKS],
    akm_line_req_if.src bank_req[NUM_BANKS],
    akm_bank_hold_if.xbar bank_hold[NUM_BANKS]
);

  localparam int unsigned SIDE_QUEUE_DEPTH = 2;
  localparam int unsigned REQ_W = $bits(akm_line_req_t);
  localparam int unsigned HOST_INDEX = NUM_DEV_PORTS;
  localparam int unsigned PROBE_INDEX = NUM_DEV_PORTS + 1;

  // One write slot per port queue entry, so a port never waits for a slot
  // while the queue of its next request has room
  localparam int unsigned WRITE_SLOTS = NUM_BANKS * XBAR_QUEUE_DEPTH;
  localparam int unsigned SLOT_W = $clog2(WRITE_SLOTS);

  typedef struct packed {
    akm_op_e op;
    logic [SRC_W-1:0] src;
    logic [LINE_ADDR_W-1:0] line;
    logic [TENANT_W-1:0] tenant;
    logic [REQ_TAG_W-1:0] tag;
  } header_t;

  typedef struct packed {
    logic [STRB_W-1:0] be;
    logic [DATA_W-1:0] data;
  } payload_t;

  typedef struct packed {
    header_t header;
    logic write;
    logic [SLOT_W-1:0] slot;
  } port_entry_t;

  logic [NUM_DEV_PORTS-1:0] port_valid;
  logic [NUM_DEV_PORTS-1:0] port_ready;
  akm_line_req_t port_data[NUM_DEV_PORTS];
  logic [NUM_DEV_PORTS-1:0][BANK_W-1:0] port_bank;
  logic [NUM_DEV_PORTS-1:0] port_write;
  logic [NUM_DEV_PORTS-1:0][NUM_BANKS-1:0] queue_push_ready;
  logic [NUM_DEV_PORTS-1:0][NUM_BANKS-1:0][$clog2(XBAR_QUEUE_DEPTH+1)-1:0] queue_count_unused;

  // Write slots and buffers
  logic [NUM_DEV_PORTS-1:0][WRITE_SLOTS-1:0] slot_free;
  logic [NUM_DEV_PORTS-1:0] slot_available;
  logic [NUM_DEV_PORTS-1:0][SLOT_W-1:0] free_slot;
  logic [NUM_DEV_PORTS-1:0] write_push;
  logic [NUM_DEV_PORTS-1:0] buffer_read;
  logic [NUM_DEV_PORTS-1:0][SLOT_W-1:0] buffer_read_slot;
  payload_t buffer_data[NUM_DEV_PORTS];

  // Buffer read port of each port, one bank per cycle
  logic [NUM_DEV_PORTS-1:0][NUM_BANKS-1:0] read_wanted;
  logic [NUM_DEV_PORTS-1:0][NUM_BANKS-1:0] read_allowed;
  logic [NUM_DEV_PORTS-1:0][BANK_W-1:0] read_bank;
  logic [NUM_DEV_PORTS-1:0] read_any_unused;

  // Per bank, one entry per source in SRC order
  logic [NUM_BANKS-1:0][NUM_BANK_SOURCES-1:0] source_valid;
  logic [NUM_BANKS-1:0][NUM_BANK_SOURCES-1:0] source_eligible;
  logic [NUM_BANKS-1:0][NUM_BANK_SOURCES-1:0] source_pop;
  port_entry_t port_head[NUM_BANKS][NUM_DEV_PORTS];
  logic [NUM_BANKS-1:0][NUM_DEV_PORTS-1:0] head_write;
  logic [NUM_BANKS-1:0][NUM_DEV_PORTS-1:0] head_held;
  logic [NUM_BANKS-1:0] probe_only;

  logic [NUM_BANKS-1:0] host_valid;
  logic [NUM_BANKS-1:0] host_ready;
  akm_line_req_t host_data[NUM_BANKS];
  akm_line_req_t host_head[NUM_BANKS];
  logic [NUM_BANKS-1:0] probe_valid;
  logic [NUM_BANKS-1:0] probe_ready;
  akm_line_req_t probe_data[NUM_BANKS];
  header_t probe_head[NUM_BANKS];
  logic [NUM_BANKS-1:0] bank_ready;
  logic [NUM_BANKS-1:0] load;
  logic [NUM_BANKS-1:0] out_valid;
  akm_line_req_t out_data[NUM_BANKS];

  // Port side
  for (genvar p = 0; p < NUM_DEV_PORTS; p++) begin : g_port
    port_entry_t entry;
    payload_t payload;

    assign port_valid[p] = port_req[p].valid;
    assign port_data[p] = port_req[p].req;
    assign port_bank[p] = bank_of(port_req[p].req.line);
    assign port_write[p] = (port_req[p].req.op == OP_DEV_WR);
    assign port_ready[p] = queue_push_ready[p][port_bank[p]];
    assign port_req[p].ready = port_ready[p];
    assign write_push[p] = port_valid[p] && port_ready[p] && port_write[p];

    assign entry.header.op = port_data[p].op;
    assign entry.header.src = port_data[p].src;
    assign entry.header.line = port_data[p].line;
    assign entry.header.tenant = port_data[p].tenant;
    assign entry.header.tag = port_data[p].tag;
    assign entry.write = port_write[p];
    assign entry.slot = free_slot[p];
    assign payload.be = port_data[p].be;
    assign payload.data = port_data[p].data;

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_queue
      akm_fifo #(
          .WIDTH($bits(port_entry_t)),
          .DEPTH(XBAR_QUEUE_DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .push_valid(port_valid[p] && (port_bank[p] == BANK_W'(b))),
          .push_ready(queue_push_ready[p][b]),
          .push_data(entry),
          .pop_valid(source_valid[b][p]),
          .pop_ready(source_pop[b][p]),
          .pop_data(port_head[b][p]),
          .count(queue_count_unused[p][b])
      );
    end

    // Lowest free slot
    always_comb begin
      slot_available[p] = 1'b0;
      free_slot[p] = '0;
      for (int s = int'(WRITE_SLOTS) - 1; s >= 0; s--) begin
        if (slot_free[p][s]) begin
          slot_available[p] = 1'b1;
          free_slot[p] = SLOT_W'(s);
        end
      end
    end

    // A slot is free again once its data has been read for a bank
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_free[p] <= '1;
      end else begin
        if (write_push[p]) begin
          slot_free[p][free_slot[p]] <= 1'b0;
        end
        if (buffer_read[p]) begin
          slot_free[p][buffer_read_slot[p]] <= 1'b1;
        end
      end
    end

    akm_ram_1r1w #(
        .WIDTH($bits(payload_t)),
        .DEPTH(WRITE_SLOTS)
    ) u_write_data (
        .clk(clk),
        .we(write_push[p]),
        .waddr(free_slot[p]),
        .wdata(payload),
        .re(buffer_read[p]),
        .raddr(buffer_read_slot[p]),
        .rdata(buffer_data[p])
    );

    // Banks that would take a write from this port share its read port
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_want
      assign head_write[b][p] = port_head[b][p].write;
      assign read_wanted[p][b] = source_valid[b][p] && head_write[b][p] && !head_held[b][p] &&
          !probe_only[b] && load[b];
    end

    akm_rr_arb #(
        .N(NUM_BANKS)
    ) u_read_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(read_wanted[p]),
        .advance(buffer_read[p]),
        .grant(read_allowed[p]),
        .grant_idx(read_bank[p]),
        .grant_valid(read_any_unused[p])
    );

    assign buffer_read_slot[p] = port_head[read_bank[p]][p].slot;

    always_comb begin
      buffer_read[p] = 1'b0;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        buffer_read[p] = buffer_read[p] || (source_pop[b][p] && head_write[b][p]);
      end
    end
  end

  // Bank side
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [NUM_BANK_SOURCES-1:0] grant;
    logic [SRC_W-1:0] grant_index;
    logic grant_valid;
    logic [$clog2(SIDE_QUEUE_DEPTH+1)-1:0] host_count_unused;
    logic [$clog2(SIDE_QUEUE_DEPTH+1)-1:0] probe_count_unused;
    header_t grant_header;
    logic grant_port_write;
    header_t out_header;
    payload_t out_payload;
    logic [DEV_PORT_W-1:0] out_port;
    logic out_from_buffer;
    payload_t presented;
    header_t probe_push;
    header_t host_header;
    akm_line_req_t unused_probe_fields;

    akm_fifo #(
        .WIDTH(REQ_W),
        .DEPTH(SIDE_QUEUE_DEPTH)
    ) u_host_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(host_valid[b]),
        .push_ready(host_ready[b]),
        .push_data(host_data[b]),
        .pop_valid(source_valid[b][HOST_INDEX]),
        .pop_ready(source_pop[b][HOST_INDEX]),
        .pop_data(host_head[b]),
        .count(host_count_unused)
    );

    // Probes carry no data, and the checker holds the probe source to that
    akm_fifo #(
        .WIDTH($bits(header_t)),
        .DEPTH(SIDE_QUEUE_DEPTH)
    ) u_probe_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(probe_valid[b]),
        .push_ready(probe_ready[b]),
        .push_data(probe_push),
        .pop_valid(source_valid[b][PROBE_INDEX]),
        .pop_ready(source_pop[b][PROBE_INDEX]),
        .pop_data(probe_head[b]),
        .count(probe_count_unused)
    );

    assign host_valid[b] = host_req[b].valid;
    assign host_data[b] = host_req[b].req;
    assign host_req[b].ready = host_ready[b];
    assign probe_valid[b] = probe_req[b].valid;
    assign probe_data[b] = probe_req[b].req;
    assign probe_req[b].ready = probe_ready[b];
    assign bank_ready[b] = bank_req[b].ready;
    assign probe_only[b] = bank_hold[b].probe_only;
    assign unused_probe_fields = probe_data[b];

    assign probe_push.op = probe_data[b].op;
    assign probe_push.src = probe_data[b].src;
    assign probe_push.line = probe_data[b].line;
    assign probe_push.tenant = probe_data[b].tenant;
    assign probe_push.tag = probe_data[b].tag;

    assign host_header.op = host_head[b].op;
    assign host_header.src = host_head[b].src;
    assign host_header.line = host_head[b].line;
    assign host_header.tenant = host_head[b].tenant;
    assign host_header.tag = host_head[b].tag;

    // A port write is eligible only with its port's buffer read. A head whose
    // tenant the bank holds waits in its queue. While the bank has room only
    // for probes, nothing else is loaded, so that a probe never waits behind
    // a request the bank cannot take.
    for (genvar p = 0; p < NUM_DEV_PORTS; p++) begin : g_eligible
      assign head_held[b][p] = bank_hold[b].hold[port_head[b][p].header.tenant];
      assign source_eligible[b][p] = source_valid[b][p] && !head_held[b][p] &&
          !probe_only[b] && (!head_write[b][p] || read_allowed[p][b]);
    end
    assign source_eligible[b][HOST_INDEX]  = source_valid[b][HOST_INDEX] && !probe_only[b];
    assign source_eligible[b][PROBE_INDEX] = source_valid[b][PROBE_INDEX];

    akm_rr_arb #(
        .N(NUM_BANK_SOURCES)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(source_eligible[b]),
        .advance(load[b]),
        .grant(grant),
        .grant_idx(grant_index),
        .grant_valid(grant_valid)
    );

    assign load[b] = !out_valid[b] || bank_ready[b];
    assign source_pop[b] = load[b] ? grant : '0;

    always_comb begin
      grant_port_write = 1'b0;
      if (grant_index == SRC_W'(HOST_INDEX)) begin
        grant_header = host_header;
      end else if (grant_index == SRC_W'(PROBE_INDEX)) begin
        grant_header = probe_head[b];
      end else begin
        grant_header = port_head[b][grant_index[DEV_PORT_W-1:0]].header;
        grant_port_write = head_write[b][grant_index[DEV_PORT_W-1:0]];
      end
    end

    // Output register
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid[b] <= 1'b0;
        out_from_buffer <= 1'b0;
      end else if (load[b]) begin
        out_valid[b] <= grant_valid;
        out_from_buffer <= grant_valid && grant_port_write;
      end else if (out_from_buffer) begin
        out_from_buffer <= 1'b0;
      end
    end

    // The buffer output holds only until the port's next buffer read, so a
    // stalled bank keeps its own copy of the write data from the first cycle
    always_ff @(posedge clk) begin
      if (load[b] && grant_valid) begin
        out_header <= grant_header;
        out_port   <= grant_index[DEV_PORT_W-1:0];
        if (grant_index == SRC_W'(HOST_INDEX)) begin
          out_payload.be   <= host_head[b].be;
          out_payload.data <= host_head[b].data;
        end else begin
          out_payload <= '0;
        end
      end else if (!load[b] && out_from_buffer) begin
        out_payload <= buffer_data[out_port];
      end
    end

    assign presented = out_from_buffer ? buffer_data[out_port] : out_payload;

    always_comb begin
      out_data[b].op = out_header.op;
      out_data[b].src = out_header.src;
      out_data[b].line = out_header.line;
      out_data[b].tenant = out_header.tenant;
      out_data[b].tag = out_header.tag;
      out_data[b].be = presented.be;
      out_data[b].data = presented.data;
    end

    assign bank_req[b].valid = out_valid[b];
    assign bank_req[b].req   = out_data[b];
  end

endmodule
