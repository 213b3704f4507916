// Sparse HBM for the frame allocator's memory source: random latency and
// answer order, request backpressure, injected errors and the check that the
// source never has two accesses to one line in flight
module tb_frame_mem (
    input logic clk,
    input logic rst_n,
    akm_mem_if.port mem
);
  import akm_pkg::*;

  typedef bit [27:0] line_t;

  typedef struct {
    akm_mem_rsp_t rsp;
    longint due;
    line_t line;
  } pending_t;

  bit [DATA_W-1:0] store[line_t];
  int unsigned fail_reads[line_t];
  int unsigned fail_writes[line_t];
  int unsigned write_count[line_t];
  int unsigned read_count[line_t];
  pending_t pending[$];
  bit busy[line_t];
  int errors = 0;
  int unsigned min_latency = 10;
  int unsigned max_latency = 60;
  int unsigned stall_percent = 10;
  int unsigned max_in_flight = 0;

  function automatic bit [DATA_W-1:0] peek(input line_t line);
    return store.exists(line) ? store[line] : '0;
  endfunction

  function automatic void clear_counts();
    write_count.delete();
    read_count.delete();
  endfunction

  function automatic void accept(input akm_mem_req_t req);
    pending_t entry;
    line_t line;
    bit [DATA_W-1:0] data;
    bit failed;

    line = req.addr[33:6];
    if (req.port >= NUM_HBM_PORTS || req.addr[37:34] != 0 || req.addr[5:0] != 0) begin
      $display("ERROR mem: bad request port %0d address %h", req.port, req.addr);
      errors++;
    end else if (int'(req.port) != int'(line[1:0] ^ line[7:6])) begin
      $display("ERROR mem: HBM line %h on port %0d", line, req.port);
      errors++;
    end
    if (busy.exists(line)) begin
      $display("ERROR mem: second access to line %h while one is in flight", line);
      errors++;
    end
    busy[line] = 1'b1;

    failed = 1'b0;
    if (req.write && fail_writes.exists(line) && fail_writes[line] != 0) begin
      fail_writes[line]--;
      failed = 1'b1;
    end
    if (!req.write && fail_reads.exists(line) && fail_reads[line] != 0) begin
      fail_reads[line]--;
      failed = 1'b1;
    end

    entry.line = line;
    entry.due = longint'($urandom_range(max_latency, min_latency));
    entry.rsp.write = req.write;
    entry.rsp.tag = req.tag;
    entry.rsp.resp = failed ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    entry.rsp.data = '0;
    if (req.write) begin
      write_count[line] = write_count.exists(line) ? write_count[line] + 1 : 1;
      if (!failed) begin
        data = peek(line);
        for (int index = 0; index < STRB_W; index++) begin
          if (req.strb[index]) begin
            data[8*index+:8] = req.data[8*index+:8];
          end
        end
        store[line] = data;
      end
    end else begin
      read_count[line] = read_count.exists(line) ? read_count[line] + 1 : 1;
      entry.rsp.data   = failed ? {16{32'hdead_beef}} : peek(line);
    end
    pending.push_back(entry);
    if (pending.size() > max_in_flight) begin
      max_in_flight = pending.size();
    end
  endfunction

  always @(posedge clk) begin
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
        if (pending[index].due > 0) begin
          pending[index].due--;
        end else begin
          due_index.push_back(index);
        end
      end
      if (due_index.size() != 0) begin
        int pick;
        pick = due_index[$urandom_range(due_index.size()-1)];
        mem.rsp_valid <= 1'b1;
        mem.rsp <= pending[pick].rsp;
        busy.delete(pending[pick].line);
        pending.delete(pick);
      end else begin
        mem.rsp_valid <= 1'b0;
      end

      mem.req_ready <= ($urandom_range(99) >= stall_percent);
    end
  end

endmodule
