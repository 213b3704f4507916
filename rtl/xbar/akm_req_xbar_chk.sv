// Checker bound to every akm_req_xbar.
module akm_req_xbar_chk
  import akm_pkg::*;
#(
    parameter int unsigned WRITE_SLOTS = 16,
    parameter int unsigned SLOT_W = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic          [NUM_DEV_PORTS-1:0] port_valid,
    input logic          [NUM_DEV_PORTS-1:0] port_ready,
    input akm_line_req_t                     port_data  [NUM_DEV_PORTS],
    input logic          [    NUM_BANKS-1:0] host_valid,
    input logic          [    NUM_BANKS-1:0] host_ready,
    input akm_line_req_t                     host_data  [    NUM_BANKS],
    input logic          [    NUM_BANKS-1:0] probe_valid,
    input logic          [    NUM_BANKS-1:0] probe_ready,
    input akm_line_req_t                     probe_data [    NUM_BANKS],
    input logic          [    NUM_BANKS-1:0] bank_valid,
    input logic          [    NUM_BANKS-1:0] bank_ready,
    input akm_line_req_t                     bank_data  [    NUM_BANKS],

    // Write slots and buffer reads
    input logic [NUM_DEV_PORTS-1:0][WRITE_SLOTS-1:0] slot_free,
    input logic [NUM_DEV_PORTS-1:0] slot_available,
    input logic [NUM_DEV_PORTS-1:0] write_push,
    input logic [NUM_DEV_PORTS-1:0] buffer_read,
    input logic [NUM_DEV_PORTS-1:0][SLOT_W-1:0] buffer_read_slot,
    input logic [NUM_BANKS-1:0][NUM_BANK_SOURCES-1:0] source_pop,
    input logic [NUM_BANKS-1:0][NUM_DEV_PORTS-1:0] head_write,
    input logic [NUM_BANKS-1:0][NUM_DEV_PORTS-1:0] head_held,
    input logic [NUM_BANKS-1:0] probe_only
);

  localparam int unsigned REQ_W = $bits(akm_line_req_t);

  logic [NUM_DEV_PORTS-1:0][NUM_BANKS-1:0] write_pop;

  always_comb begin
    for (int unsigned p = 0; p < NUM_DEV_PORTS; p++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        write_pop[p][b] = source_pop[b][p] && head_write[b][p];
      end
    end
  end

  for (genvar p = 0; p < NUM_DEV_PORTS; p++) begin : g_port
    akm_handshake_chk #(
        .WIDTH(REQ_W)
    ) u_port_chk (
        .clk(clk),
        .rst_n(rst_n),
        .valid(port_valid[p]),
        .ready(port_ready[p]),
        .payload(port_data[p])
    );

    port_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_valid[p] |-> port_data[p].src == SRC_W'(p))
    else $error("%m: port %0d sent source %0d", p, port_data[p].src);

    // Only writes keep their data, so every other port request must carry none
    port_op_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_valid[p] |-> port_data[p].op inside {OP_DEV_RD, OP_DEV_WR})
    else $error("%m: port %0d sent op %0d", p, port_data[p].op);

    port_read_no_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_valid[p] && port_data[p].op != OP_DEV_WR
        |-> port_data[p].be == '0 && port_data[p].data == '0)
    else $error("%m: port %0d read carries data", p);

    write_finds_slot :
    assert property (@(posedge clk) disable iff (!rst_n) write_push[p] |-> slot_available[p])
    else $error("%m: port %0d pushed a write with no free slot", p);

    read_of_used_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        buffer_read[p] |-> !slot_free[p][buffer_read_slot[p]])
    else $error("%m: port %0d read free slot %0d", p, buffer_read_slot[p]);

    one_buffer_read :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_pop[p]))
    else $error("%m: two banks took writes of port %0d in one cycle", p);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    akm_handshake_chk #(
        .WIDTH(REQ_W)
    ) u_host_chk (
        .clk(clk),
        .rst_n(rst_n),
        .valid(host_valid[b]),
        .ready(host_ready[b]),
        .payload(host_data[b])
    );

    akm_handshake_chk #(
        .WIDTH(REQ_W)
    ) u_probe_chk (
        .clk(clk),
        .rst_n(rst_n),
        .valid(probe_valid[b]),
        .ready(probe_ready[b]),
        .payload(probe_data[b])
    );

    akm_handshake_chk #(
        .WIDTH(REQ_W)
    ) u_bank_chk (
        .clk(clk),
        .rst_n(rst_n),
        .valid(bank_valid[b]),
        .ready(bank_ready[b]),
        .payload(bank_data[b])
    );

    probe_no_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        probe_valid[b] |-> probe_data[b].be == '0 && probe_data[b].data == '0)
    else $error("%m: probe on bank %0d carries data", b);

    host_on_its_bank :
    assert property (@(posedge clk) disable iff (!rst_n) host_valid[b] |-> bank_of(
        host_data[b].line
    ) == BANK_W'(b))
    else $error("%m: host request for line %h on bank %0d", host_data[b].line, b);

    // Way probes name a set and way rather than a line, so only line
    // requests are held to the bank hash here
    routed_by_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_valid[b] && !(bank_data[b].op inside {OP_PRB_FLUSH_WAY, OP_PRB_INV_WAY})
        |-> bank_of(
        bank_data[b].line
    ) == BANK_W'(b))
    else $error("%m: line %h delivered to bank %0d", bank_data[b].line, b);

    // A head of a held tenant stays in its queue
    held_head_stays :
    assert property (@(posedge clk) disable iff (!rst_n)
        (source_pop[b][NUM_DEV_PORTS-1:0] & head_held[b]) == '0)
    else $error("%m: bank %0d took a port head of a held tenant", b);

    // Only probes are loaded while the bank has room for nothing else
    probe_only_loads :
    assert property (@(posedge clk) disable iff (!rst_n)
        probe_only[b] |-> source_pop[b][NUM_BANK_SOURCES-2:0] == '0)
    else $error("%m: bank %0d loaded a non-probe request under probe_only", b);
  end

endmodule

bind akm_req_xbar akm_req_xbar_chk #(
    .WRITE_SLOTS(WRITE_SLOTS),
    .SLOT_W(SLOT_W)
) u_akm_req_xbar_chk (
    .clk(clk),
    .rst_n(rst_n),
    .port_valid(port_valid),
    .port_ready(port_ready),
    .port_data(port_data),
    .host_valid(host_valid),
    .host_ready(host_ready),
    .host_data(host_data),
    .probe_valid(probe_valid),
    .probe_ready(probe_ready),
    .probe_data(probe_data),
    .bank_valid(out_valid),
    .bank_ready(bank_ready),
    .bank_data(out_data),
    .slot_free(slot_free),
    .slot_available(slot_available),
    .write_push(write_push),
    .buffer_read(buffer_read),
    .buffer_read_slot(buffer_read_slot),
    .source_pop(source_pop),
    .head_write(head_write),
    .head_held(head_held),
    .probe_only(probe_only)
);
