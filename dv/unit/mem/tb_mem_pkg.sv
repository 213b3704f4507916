// Knobs, flat memory model and scoreboard shared by the memory port testbench.
package tb_mem_pkg;
  import akm_pkg::*;

  typedef logic [MEM_PORT_W+MEM_ADDR_W-1:0] line_key_t;

  typedef struct {
    int unsigned port;
    bit write;
    logic [MEM_ADDR_W-1:0] addr;
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
    bit at_memory;
    bit answered;
    logic [1:0] resp;
    logic [DATA_W-1:0] read_data;
    longint unsigned request_cycle;
    longint unsigned answer_cycle;
  } pending_t;

  // Source knobs
  int unsigned source_rate[NUM_MEM_SOURCES];
  int unsigned source_write_percent[NUM_MEM_SOURCES];
  logic [NUM_MEM_PORTS-1:0] source_ports[NUM_MEM_SOURCES];
  int unsigned source_max_outstanding[NUM_MEM_SOURCES];
  bit source_valid_in_reset[NUM_MEM_SOURCES];

  // Memory knobs
  int unsigned slave_ar_ready[NUM_MEM_PORTS];
  int unsigned slave_aw_ready[NUM_MEM_PORTS];
  int unsigned slave_w_ready[NUM_MEM_PORTS];
  int unsigned slave_min_latency[NUM_MEM_PORTS];
  int unsigned slave_max_latency[NUM_MEM_PORTS];
  int unsigned slave_answer_percent[NUM_MEM_PORTS];
  int unsigned slave_error_percent[NUM_MEM_PORTS];
  bit slave_w_after_aw[NUM_MEM_PORTS];

  // Results
  longint unsigned cycle;
  int unsigned errors;
  int unsigned requests;
  int unsigned answers;
  int unsigned error_answers;
  int unsigned writes_requested;
  int unsigned writes_checked;
  int unsigned ar_count[NUM_MEM_PORTS][NUM_MEM_SOURCES];
  int unsigned aw_count[NUM_MEM_PORTS][NUM_MEM_SOURCES];
  int unsigned answers_from_port[NUM_MEM_SOURCES][NUM_MEM_PORTS];
  longint unsigned worst_issue_wait[NUM_MEM_SOURCES];
  longint unsigned worst_answer_wait[NUM_MEM_SOURCES];
  int unsigned delivery_order[$];

  pending_t pending[NUM_MEM_SOURCES][logic [MEM_TAG_W-1:0]];
  int unsigned owner_of_line[line_key_t];
  logic [DATA_W-1:0] memory[line_key_t];

  function automatic line_key_t key_of(logic [MEM_PORT_W-1:0] port, logic [MEM_ADDR_W-1:0] addr);
    return {MEM_PORT_W'(port), addr};
  endfunction

  // Contents of a line never written since the start of the test
  function automatic logic [DATA_W-1:0] initial_data(int unsigned port,
                                                     logic [MEM_ADDR_W-1:0] addr);
    logic [DATA_W-1:0] data;
    for (int word = 0; word < DATA_W / 32; word++) begin
      data[word*32+:32] = addr[37:6] ^ (32'(port) << 28) ^ (32'(word) * 32'h9E37_79B9);
    end
    return data;
  endfunction

  function automatic logic [DATA_W-1:0] merge(logic [DATA_W-1:0] old_data,
                                              logic [DATA_W-1:0] new_data, logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] result;
    for (int b = 0; b < STRB_W; b++) begin
      result[b*8+:8] = strb[b] ? new_data[b*8+:8] : old_data[b*8+:8];
    end
    return result;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // A reset drops every access in flight; memory contents stay
  function automatic void reset_traffic();
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      pending[s].delete();
    end
    owner_of_line.delete();
  endfunction

  function automatic void clear_counts();
    for (int p = 0; p < int'(NUM_MEM_PORTS); p++) begin
      for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
        ar_count[p][s] = 0;
        aw_count[p][s] = 0;
        answers_from_port[s][p] = 0;
      end
    end
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      worst_issue_wait[s]  = 0;
      worst_answer_wait[s] = 0;
    end
    delivery_order.delete();
  endfunction

  function automatic void quiet_all();
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      source_rate[s] = 0;
    end
  endfunction

  function automatic int unsigned outstanding(int unsigned source);
    return pending[source].num();
  endfunction

  function automatic int unsigned total_outstanding();
    int unsigned total = 0;
    for (int s = 0; s < int'(NUM_MEM_SOURCES); s++) begin
      total += pending[s].num();
    end
    return total;
  endfunction

  // Source handed a request to the block
  function automatic void request(int unsigned source, akm_mem_req_t req);
    pending_t  entry;
    line_key_t key = key_of(req.port, req.addr);
    if (pending[source].exists(req.tag)) begin
      fail($sformatf("source %0d reused tag %0d", source, req.tag));
      return;
    end
    if (owner_of_line.exists(key)) begin
      fail($sformatf("testbench put two accesses to port %0d line %h in flight", req.port, req.addr
           ));
      return;
    end
    entry.port = req.port;
    entry.write = req.write;
    entry.addr = req.addr;
    entry.strb = req.strb;
    entry.data = req.data;
    entry.at_memory = 1'b0;
    entry.answered = 1'b0;
    entry.resp = '0;
    entry.read_data = '0;
    entry.request_cycle = cycle;
    entry.answer_cycle = 0;
    pending[source][req.tag] = entry;
    owner_of_line[key] = source * 1024 + req.tag;
    requests++;
    writes_requested += int'(req.write);
  endfunction

  function automatic bit find_access(int unsigned port, logic [MEM_ADDR_W-1:0] addr,
                                     output int unsigned source, output int unsigned tag);
    line_key_t key = key_of(port, addr);
    if (!owner_of_line.exists(key)) begin
      return 1'b0;
    end
    source = owner_of_line[key] / 1024;
    tag = owner_of_line[key] % 1024;
    return 1'b1;
  endfunction

  // Memory took an AR
  function automatic void memory_read(int unsigned port, logic [MEM_ADDR_W-1:0] addr);
    int unsigned source;
    int unsigned tag;
    if (!find_access(port, addr, source, tag)) begin
      fail($sformatf("port %0d read %h that no source asked for", port, addr));
      return;
    end
    if (pending[source][tag].write || pending[source][tag].at_memory) begin
      fail($sformatf("port %0d read %h: not a waiting read", port, addr));
      return;
    end
    pending[source][tag].at_memory = 1'b1;
    ar_count[port][source]++;
    if (cycle - pending[source][tag].request_cycle > worst_issue_wait[source]) begin
      worst_issue_wait[source] = cycle - pending[source][tag].request_cycle;
    end
  endfunction

  // Memory took an AW with its W beat
  function automatic void memory_write(int unsigned port, logic [MEM_ADDR_W-1:0] addr,
                                       logic [STRB_W-1:0] strb, logic [DATA_W-1:0] data);
    int unsigned source;
    int unsigned tag;
    line_key_t   key = key_of(port, addr);
    if (!find_access(port, addr, source, tag)) begin
      fail($sformatf("port %0d wrote %h that no source asked for", port, addr));
      return;
    end
    if (!pending[source][tag].write || pending[source][tag].at_memory) begin
      fail($sformatf("port %0d wrote %h: not a waiting write", port, addr));
      return;
    end
    if (strb !== pending[source][tag].strb || data !== pending[source][tag].data) begin
      fail($sformatf("port %0d write %h carries the wrong data or strobes", port, addr));
    end else begin
      writes_checked++;
    end
    pending[source][tag].at_memory = 1'b1;
    aw_count[port][source]++;
    if (cycle - pending[source][tag].request_cycle > worst_issue_wait[source]) begin
      worst_issue_wait[source] = cycle - pending[source][tag].request_cycle;
    end
    if (!memory.exists(key)) begin
      memory[key] = initial_data(port, addr);
    end
    memory[key] = merge(memory[key], pending[source][tag].data, pending[source][tag].strb);
  endfunction

  // Memory sent R or B
  function automatic void memory_answer(int unsigned port, logic [MEM_ADDR_W-1:0] addr, bit write,
                                        logic [1:0] resp, logic [DATA_W-1:0] data);
    int unsigned source;
    int unsigned tag;
    line_key_t   key = key_of(port, addr);
    if (!find_access(port, addr, source, tag)) begin
      fail($sformatf("port %0d answered %h that no source asked for", port, addr));
      return;
    end
    if (!pending[source][tag].at_memory || pending[source][tag].answered
        || pending[source][tag].write != write) begin
      fail($sformatf("port %0d answered %h out of turn", port, addr));
      return;
    end
    if (!write) begin
      if (data !== (memory.exists(key) ? memory[key] : initial_data(port, addr))) begin
        fail($sformatf("memory model on port %0d returned stale data for %h", port, addr));
      end
    end
    pending[source][tag].answered = 1'b1;
    pending[source][tag].resp = resp;
    pending[source][tag].read_data = data;
    pending[source][tag].answer_cycle = cycle;
  endfunction

  // Source received an answer
  function automatic void answer(int unsigned source, akm_mem_rsp_t rsp);
    pending_t entry;
    if (!pending[source].exists(rsp.tag)) begin
      fail($sformatf("source %0d got an answer for tag %0d it never sent", source, rsp.tag));
      return;
    end
    entry = pending[source][rsp.tag];
    if (!entry.answered) begin
      fail($sformatf("source %0d tag %0d answered before memory answered", source, rsp.tag));
    end else begin
      if (rsp.write != entry.write) begin
        fail($sformatf(
             "source %0d tag %0d: write flag %0d, expected %0d",
             source,
             rsp.tag,
             rsp.write,
             entry.write
             ));
      end
      if (rsp.resp != entry.resp) begin
        fail($sformatf(
             "source %0d tag %0d: resp %0d, expected %0d", source, rsp.tag, rsp.resp, entry.resp));
      end
      if (!entry.write && rsp.data !== entry.read_data) begin
        fail($sformatf("source %0d tag %0d: wrong read data", source, rsp.tag));
      end
    end
    if (entry.resp != AXI_RESP_OKAY) begin
      error_answers++;
    end
    answers_from_port[source][entry.port]++;
    delivery_order.push_back(entry.port + (entry.write ? 8 : 0));
    if (cycle - entry.answer_cycle > worst_answer_wait[source]) begin
      worst_answer_wait[source] = cycle - entry.answer_cycle;
    end
    owner_of_line.delete(key_of(entry.port, entry.addr));
    pending[source].delete(rsp.tag);
    answers++;
  endfunction

endpackage
