// Request crossbar from the device ports, the host agent and the probe source
// into the four banks.
// Every (port, bank) pair has its own queue, so a port stalls only when the
// queue for the bank of its next request is full. Each bank takes one request
// per cycle, picked round-robin over the four port queues and its own host and
// probe queues, into an output register that holds while the bank stalls.
module akm_req_xbar
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    akm_line_req_if.dst port_req[NUM_DEV_PORTS],
    akm_line_req_if.dst host_req[NUM_BANKS],
    akm_line_req_if.dst probe_req[NUM_BANKS],
    akm_line_req_if.src bank_req[NUM_BANKS]
);

  localparam int unsigned SIDE_QUEUE_DEPTH = 2;
  localparam int unsigned REQ_W = $bits(akm_line_req_t);
  localparam int unsigned HOST_INDEX = NUM_DEV_PORTS;
  localparam int unsigned PROBE_INDEX = NUM_DEV_PORTS + 1;

  logic [NUM_DEV_PORTS-1:0] port_valid;
  logic [NUM_DEV_PORTS-1:0] port_ready;
  akm_line_req_t port_data[NUM_DEV_PORTS];
  logic [NUM_DEV_PORTS-1:0][BANK_W-1:0] port_bank;
  logic [NUM_DEV_PORTS-1:0][NUM_BANKS-1:0] queue_push_ready;

  // Per bank, one entry per source in SRC order
  logic [NUM_BANKS-1:0][NUM_BANK_SOURCES-1:0] source_valid;
  logic [NUM_BANKS-1:0][NUM_BANK_SOURCES-1:0] source_pop;
  akm_line_req_t source_data[NUM_BANKS][NUM_BANK_SOURCES];

  logic [NUM_BANKS-1:0] host_valid;
  logic [NUM_BANKS-1:0] host_ready;
  akm_line_req_t host_data[NUM_BANKS];
  logic [NUM_BANKS-1:0] probe_valid;
  logic [NUM_BANKS-1:0] probe_ready;
  akm_line_req_t probe_data[NUM_BANKS];
  logic [NUM_BANKS-1:0] bank_ready;
  logic [NUM_BANKS-1:0] out_valid;
  logic [NUM_DEV_PORTS-1:0][NUM_BANKS-1:0][$clog2(XBAR_QUEUE_DEPTH+1)-1:0] queue_count_unused;
  akm_line_req_t out_data[NUM_BANKS];

  // Port side
  for (genvar p = 0; p < NUM_DEV_PORTS; p++) begin : g_port
    assign port_valid[p] = port_req[p].valid;
    assign port_data[p] = port_req[p].req;
    assign port_bank[p] = bank_of(port_req[p].req.line);
    assign port_ready[p] = queue_push_ready[p][port_bank[p]];
    assign port_req[p].ready = port_ready[p];

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_queue
      akm_fifo #(
          .WIDTH(REQ_W),
          .DEPTH(XBAR_QUEUE_DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .push_valid(port_valid[p] && (port_bank[p] == BANK_W'(b))),
          .push_ready(queue_push_ready[p][b]),
          .push_data(port_data[p]),
          .pop_valid(source_valid[b][p]),
          .pop_ready(source_pop[b][p]),
          .pop_data(source_data[b][p]),
          .count(queue_count_unused[p][b])
      );
    end
  end

  // Bank side
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic load;
    logic [NUM_BANK_SOURCES-1:0] grant;
    logic [SRC_W-1:0] grant_index;
    logic grant_valid;
    logic [$clog2(SIDE_QUEUE_DEPTH+1)-1:0] host_count_unused;
    logic [$clog2(SIDE_QUEUE_DEPTH+1)-1:0] probe_count_unused;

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
        .pop_data(source_data[b][HOST_INDEX]),
        .count(host_count_unused)
    );

    akm_fifo #(
        .WIDTH(REQ_W),
        .DEPTH(SIDE_QUEUE_DEPTH)
    ) u_probe_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(probe_valid[b]),
        .push_ready(probe_ready[b]),
        .push_data(probe_data[b]),
        .pop_valid(source_valid[b][PROBE_INDEX]),
        .pop_ready(source_pop[b][PROBE_INDEX]),
        .pop_data(source_data[b][PROBE_INDEX]),
        .count(probe_count_unused)
    );

    assign host_valid[b] = host_req[b].valid;
    assign host_data[b] = host_req[b].req;
    assign host_req[b].ready = host_ready[b];
    assign probe_valid[b] = probe_req[b].valid;
    assign probe_data[b] = probe_req[b].req;
    assign probe_req[b].ready = probe_ready[b];
    assign bank_ready[b] = bank_req[b].ready;

    akm_rr_arb #(
        .N(NUM_BANK_SOURCES)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(source_valid[b]),
        .advance(load),
        .grant(grant),
        .grant_idx(grant_index),
        .grant_valid(grant_valid)
    );

    assign load = !out_valid[b] || bank_ready[b];
    assign source_pop[b] = load ? grant : '0;

    // Output register
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid[b] <= 1'b0;
      end else if (load) begin
        out_valid[b] <= grant_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (load && grant_valid) begin
        out_data[b] <= source_data[b][grant_index];
      end
    end

    assign bank_req[b].valid = out_valid[b];
    assign bank_req[b].req   = out_data[b];
  end

endmodule
