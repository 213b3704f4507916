// Checker bound to akm_mem_ports: source channels and answer routing.
module akm_mem_ports_chk
  import akm_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic         [NUM_MEM_SOURCES-1:0]                 source_valid,
    input logic         [NUM_MEM_SOURCES-1:0]                 source_ready,
    input akm_mem_req_t                                       source_req         [NUM_MEM_SOURCES],
    input logic         [  NUM_MEM_PORTS-1:0]                 read_answer_valid,
    input logic         [  NUM_MEM_PORTS-1:0][ MEM_SRC_W-1:0] read_answer_source,
    input logic         [  NUM_MEM_PORTS-1:0]                 write_answer_valid,
    input logic         [  NUM_MEM_PORTS-1:0][ MEM_SRC_W-1:0] write_answer_source,
    input logic         [NUM_MEM_SOURCES-1:0]                 deliver_valid_q,
    input logic         [NUM_MEM_SOURCES-1:0][NUM_MEM_PORTS-1:0] deliver_read_q,
    input logic         [NUM_MEM_SOURCES-1:0][NUM_MEM_PORTS-1:0] deliver_write_q
);

  for (genvar s = 0; s < NUM_MEM_SOURCES; s++) begin : g_source
    request_names_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        source_valid[s] |-> int'(source_req[s].port) < int'(NUM_MEM_PORTS))
    else $error("%m: source %0d names port %0d", s, source_req[s].port);

    no_ready_in_reset :
    assert property (@(posedge clk) !rst_n |-> !source_ready[s])
    else $error("%m: source %0d ready in reset", s);

    one_answer_per_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0({deliver_read_q[s], deliver_write_q[s]})
        && deliver_valid_q[s] == ({deliver_read_q[s], deliver_write_q[s]} != '0))
    else $error("%m: source %0d takes %b", s, {deliver_read_q[s], deliver_write_q[s]});

    for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_from
      read_from_accepted_port :
      assert property (@(posedge clk) disable iff (!rst_n)
          deliver_read_q[s][p] |-> read_answer_valid[p]
          && read_answer_source[p] == MEM_SRC_W'(s))
      else $error("%m: source %0d got no read answer from port %0d", s, p);

      write_from_accepted_port :
      assert property (@(posedge clk) disable iff (!rst_n)
          deliver_write_q[s][p] |-> write_answer_valid[p]
          && write_answer_source[p] == MEM_SRC_W'(s))
      else $error("%m: source %0d got no write answer from port %0d", s, p);
    end

    akm_handshake_chk #(
        .WIDTH($bits(akm_mem_req_t))
    ) u_req_handshake_chk (
        .clk(clk),
        .rst_n(rst_n),
        .valid(source_valid[s]),
        .ready(source_ready[s]),
        .payload(source_req[s])
    );
  end

  // Every answer a port sends has a source waiting for it
  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_port
    logic read_claimed;
    logic write_claimed;

    always_comb begin
      read_claimed  = 1'b0;
      write_claimed = 1'b0;
      for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
        read_claimed  = read_claimed || deliver_read_q[s][p];
        write_claimed = write_claimed || deliver_write_q[s][p];
      end
    end

    read_answer_claimed :
    assert property (@(posedge clk) disable iff (!rst_n) read_answer_valid[p] |-> read_claimed)
    else $error("%m: port %0d read answer taken by no source", p);

    write_answer_claimed :
    assert property (@(posedge clk) disable iff (!rst_n) write_answer_valid[p] |-> write_claimed)
    else $error("%m: port %0d write answer taken by no source", p);
  end

endmodule

bind akm_mem_ports akm_mem_ports_chk u_akm_mem_ports_chk (
    .clk(clk),
    .rst_n(rst_n),
    .source_valid(source_valid),
    .source_ready(source_ready),
    .source_req(source_req),
    .read_answer_valid(read_answer_valid),
    .read_answer_source(read_answer_source),
    .write_answer_valid(write_answer_valid),
    .write_answer_source(write_answer_source),
    .deliver_valid_q(deliver_valid_q),
    .deliver_read_q(deliver_read_q),
    .deliver_write_q(deliver_write_q)
);
