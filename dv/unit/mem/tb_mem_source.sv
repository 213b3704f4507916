// Random request source for one memory port source slot.
module tb_mem_source
  import akm_pkg::*;
  import tb_mem_pkg::*;
#(
    parameter int unsigned SOURCE = 0
) (
    input logic clk,
    input logic rst_n,
    akm_mem_if.src mem
);

  localparam int unsigned LINES = 512;
  localparam int unsigned TAGS = 2 ** MEM_TAG_W;

  bit tag_busy[TAGS];

  function automatic bit pick(output akm_mem_req_t req);
    int unsigned port;
    int unsigned tries;
    logic [MEM_ADDR_W-1:0] addr;
    int unsigned tag;
    if (source_ports[SOURCE] == '0 || outstanding(SOURCE) >= source_max_outstanding[SOURCE]) begin
      return 1'b0;
    end
    do begin
      port = $urandom_range(NUM_MEM_PORTS - 1);
    end while (!source_ports[SOURCE][port]);
    tries = 0;
    do begin
      addr = '0;
      addr[36:34] = 3'(SOURCE);
      addr[6+:9] = 9'($urandom_range(LINES - 1));
      addr[20+:4] = 4'($urandom_range(15));
      tries++;
    end while (owner_of_line.exists(
        key_of(port, addr)
    ) && tries < 16);
    if (owner_of_line.exists(key_of(port, addr))) begin
      return 1'b0;
    end
    tag = $urandom_range(TAGS - 1);
    while (tag_busy[tag]) begin
      tag = (tag + 1) % TAGS;
    end
    req.port  = MEM_PORT_W'(port);
    req.write = ($urandom_range(99) < source_write_percent[SOURCE]);
    req.addr  = addr;
    req.tag   = MEM_TAG_W'(tag);
    req.strb  = {$urandom, $urandom};
    if ($urandom_range(3) == 0) begin
      req.strb = '1;
    end
    for (int word = 0; word < DATA_W / 32; word++) begin
      req.data[word*32+:32] = $urandom;
    end
    return 1'b1;
  endfunction

  akm_mem_req_t next_req;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < int'(TAGS); t++) begin
        tag_busy[t] = 1'b0;
      end
      mem.req_valid <= 1'b0;
      if (source_valid_in_reset[SOURCE] && pick(next_req)) begin
        mem.req_valid <= 1'b1;
        mem.req <= next_req;
      end
    end else begin
      if (mem.rsp_valid) begin
        answer(SOURCE, mem.rsp);
        tag_busy[mem.rsp.tag] = 1'b0;
      end

      if (mem.req_valid && mem.req_ready) begin
        request(SOURCE, mem.req);
        tag_busy[mem.req.tag] = 1'b1;
        mem.req_valid <= 1'b0;
      end

      if ((!mem.req_valid || mem.req_ready) && $urandom_range(99) < source_rate[SOURCE]) begin
        if (pick(next_req)) begin
          mem.req_valid <= 1'b1;
          mem.req <= next_req;
        end
      end
    end
  end

endmodule
