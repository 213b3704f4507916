// Memory ports stand-in for one source: random latency, out-of-order answers, error injection
module tb_mem_model #(
    parameter int SOURCE = 0
) (
    input logic clk,
    input logic rst_n,
    akm_mem_if.port mem
);
  import akm_pkg::*;
  import tb_mem_pkg::*;

  typedef struct {
    akm_mem_rsp_t rsp;
    longint due;
    key_t key;
  } pending_t;

  pending_t pending[$];
  bit busy[key_t];
  longint cycle = 0;
  int errors = 0;
  int unsigned reads = 0;
  int unsigned writes = 0;
  int unsigned error_answers = 0;

  function automatic void accept(input akm_mem_req_t req);
    key_t key;
    pending_t entry;
    bit [DATA_W-1:0] line;
    request_t record;
    bit hbm;
    bit failed;

    hbm = (req.port < NUM_HBM_PORTS);
    if (req.port >= NUM_MEM_PORTS) begin
      $display("ERROR mem%0d: port %0d out of range", SOURCE, req.port);
      errors++;
    end else if (hbm && (req.addr[37:34] != 0 || hbm_port(req.addr[33:0]) != int'(req.port))) begin
      $display("ERROR mem%0d: HBM address %h on port %0d", SOURCE, req.addr, req.port);
      errors++;
    end else if (!hbm && ddr_port(req.addr) != int'(req.port)) begin
      $display("ERROR mem%0d: DDR address %h on port %0d", SOURCE, req.addr, req.port);
      errors++;
    end
    if (req.addr[5:0] != 0) begin
      $display("ERROR mem%0d: address %h not line aligned", SOURCE, req.addr);
      errors++;
    end

    key = hbm ? hbm_key(req.addr[33:0]) : ddr_key(req.addr);
    if (busy.exists(key)) begin
      $display("ERROR mem%0d: second access to line %h while one is in flight", SOURCE, key);
      errors++;
    end
    busy[key] = 1'b1;

    entry.key = key;
    entry.due = cycle + longint'($urandom_range(max_latency, min_latency));
    entry.rsp.write = req.write;
    entry.rsp.tag = req.tag;
    failed = error_key.exists(key) || (req.write && write_error_key.exists(key));
    entry.rsp.resp = failed ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    entry.rsp.data = '0;
    if (req.write) begin
      writes++;
      if (!failed) begin
        line = peek(key);
        for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
          if (req.strb[byte_index]) begin
            line[8*byte_index+:8] = req.data[8*byte_index+:8];
          end
        end
        store[key] = line;
      end
    end else begin
      reads++;
      read_count[key] = read_count.exists(key) ? read_count[key] + 1 : 1;
      if (!error_key.exists(key)) begin
        entry.rsp.data = peek(key);
      end
    end
    if (entry.rsp.resp != AXI_RESP_OKAY) begin
      error_answers++;
    end
    pending.push_back(entry);

    record.source = SOURCE;
    record.port = req.port;
    record.write = req.write;
    record.addr = req.addr;
    record.tag = req.tag;
    record.strb = req.strb;
    record.cycle = cycle;
    request_log.push_back(record);
  endfunction

  function automatic akm_mem_rsp_t noise_rsp();
    akm_mem_rsp_t rsp;
    rsp.write = 1'($urandom);
    rsp.tag = MEM_TAG_W'($urandom);
    rsp.resp = 2'($urandom);
    for (int word = 0; word < DATA_W / 32; word++) begin
      rsp.data[32*word+:32] = $urandom;
    end
    return rsp;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      pending.delete();
      busy.delete();
      mem.req_ready <= 1'b0;
      mem.rsp_valid <= 1'b0;
    end else begin
      int due_index[$];

      if (mem.req_valid && mem.req_ready) begin
        accept(mem.req);
      end

      due_index = {};
      foreach (pending[index]) begin
        if (pending[index].due <= cycle) begin
          due_index.push_back(index);
        end
      end
      if (due_index.size() != 0) begin
        int pick;
        pick = due_index[$urandom_range(due_index.size()-1)];
        mem.rsp_valid <= 1'b1;
        mem.rsp <= pending[pick].rsp;
        busy.delete(pending[pick].key);
        pending.delete(pick);
      end else begin
        mem.rsp_valid <= 1'b0;
        // Random answer payload while no answer is valid, which the source
        // must ignore
        if (idle_noise) begin
          mem.rsp <= noise_rsp();
        end
      end

      mem.req_ready <= ($urandom_range(99) >= stall_percent);
    end
  end

endmodule
