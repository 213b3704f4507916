// AXI4 memory model for one memory port: random ready, latency, order and errors.
module tb_mem_axi_slave
  import akm_pkg::*;
  import tb_mem_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [MEM_ID_W-1:0] awid,
    input logic [MEM_ADDR_W-1:0] awaddr,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic awvalid,
    output logic awready,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb,
    input logic wlast,
    input logic wvalid,
    output logic wready,
    output logic [MEM_ID_W-1:0] bid,
    output logic [1:0] bresp,
    output logic bvalid,
    input logic bready,
    input logic [MEM_ID_W-1:0] arid,
    input logic [MEM_ADDR_W-1:0] araddr,
    input logic [AXI_LEN_W-1:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic arvalid,
    output logic arready,
    output logic [MEM_ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast,
    output logic rvalid,
    input logic rready
);

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    logic [MEM_ADDR_W-1:0] addr;
    longint unsigned due;
  } job_t;

  job_t read_jobs[$];
  job_t write_jobs[$];
  job_t aw_waiting[$];
  logic [STRB_W+DATA_W-1:0] w_waiting[$];
  logic [DATA_W-1:0] store[line_key_t];
  bit read_id_out[2**MEM_ID_W];
  bit write_id_out[2**MEM_ID_W];
  int unsigned reads_out;
  int unsigned most_reads_out;
  int unsigned writes_out;
  int unsigned most_writes_out;
  int unsigned aw_taken;
  int unsigned w_taken;

  function automatic longint unsigned due_time();
    return cycle + 64'($urandom_range(slave_max_latency[PORT], slave_min_latency[PORT]));
  endfunction

  function automatic logic [1:0] pick_resp();
    if ($urandom_range(99) < slave_error_percent[PORT]) begin
      return ($urandom_range(1) == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    end
    return AXI_RESP_OKAY;
  endfunction

  // Index of a random job that is due, or -1
  function automatic int pick_due(ref job_t jobs[$]);
    int due[$];
    for (int i = 0; i < jobs.size(); i++) begin
      if (jobs[i].due <= cycle) begin
        due.push_back(i);
      end
    end
    if (due.size() == 0) begin
      return -1;
    end
    return due[$urandom_range(due.size()-1)];
  endfunction

  logic [MEM_ADDR_W-1:0] r_addr;
  logic [MEM_ADDR_W-1:0] b_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_jobs.delete();
      write_jobs.delete();
      aw_waiting.delete();
      w_waiting.delete();
      for (int i = 0; i < 2 ** MEM_ID_W; i++) begin
        read_id_out[i]  = 1'b0;
        write_id_out[i] = 1'b0;
      end
      reads_out = 0;
      writes_out = 0;
      aw_taken = 0;
      w_taken = 0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      rlast   <= 1'b1;
    end else begin
      // Requests
      if (arvalid && arready) begin
        if (arlen != 0 || arsize != 3'd6 || arburst != AXI_BURST_INCR) begin
          fail($sformatf("port %0d AR is not a single line beat", PORT));
        end
        if (read_id_out[arid]) begin
          fail($sformatf("port %0d AR reuses outstanding ID %h", PORT, arid));
        end
        read_id_out[arid] = 1'b1;
        reads_out++;
        if (reads_out > most_reads_out) begin
          most_reads_out = reads_out;
        end
        memory_read(PORT, araddr);
        read_jobs.push_back('{arid, araddr, due_time()});
      end

      if (awvalid && awready) begin
        if (awlen != 0 || awsize != 3'd6 || awburst != AXI_BURST_INCR) begin
          fail($sformatf("port %0d AW is not a single line beat", PORT));
        end
        if (write_id_out[awid]) begin
          fail($sformatf("port %0d AW reuses outstanding ID %h", PORT, awid));
        end
        write_id_out[awid] = 1'b1;
        writes_out++;
        if (writes_out > most_writes_out) begin
          most_writes_out = writes_out;
        end
        aw_waiting.push_back('{awid, awaddr, 0});
        aw_taken++;
      end

      if (wvalid && wready) begin
        if (!wlast) begin
          fail($sformatf("port %0d W beat without WLAST", PORT));
        end
        w_waiting.push_back({wstrb, wdata});
        w_taken++;
      end

      // A W beat belongs to the oldest AW without one
      while (aw_waiting.size() != 0 && w_waiting.size() != 0) begin
        job_t job;
        logic [STRB_W+DATA_W-1:0] beat;
        job  = aw_waiting.pop_front();
        beat = w_waiting.pop_front();
        memory_write(PORT, job.addr, beat[DATA_W+:STRB_W], beat[DATA_W-1:0]);
        if (!store.exists(key_of(PORT, job.addr))) begin
          store[key_of(PORT, job.addr)] = initial_data(PORT, job.addr);
        end
        store[key_of(PORT, job.addr)] =
            merge(store[key_of(PORT, job.addr)], beat[DATA_W-1:0], beat[DATA_W+:STRB_W]);
        job.due = due_time();
        write_jobs.push_back(job);
      end

      // Answers
      if (rvalid && rready) begin
        memory_answer(PORT, r_addr, 1'b0, rresp, rdata);
        read_id_out[rid] = 1'b0;
        reads_out--;
        rvalid <= 1'b0;
      end
      if (bvalid && bready) begin
        memory_answer(PORT, b_addr, 1'b1, bresp, '0);
        write_id_out[bid] = 1'b0;
        writes_out--;
        bvalid <= 1'b0;
      end

      if ((!rvalid || rready) && $urandom_range(99) < slave_answer_percent[PORT]) begin
        int index;
        line_key_t key;
        index = pick_due(read_jobs);
        if (index >= 0) begin
          key = key_of(PORT, read_jobs[index].addr);
          rvalid <= 1'b1;
          rid <= read_jobs[index].id;
          r_addr <= read_jobs[index].addr;
          rdata <= store.exists(key) ? store[key] : initial_data(PORT, read_jobs[index].addr);
          rresp <= pick_resp();
          read_jobs.delete(index);
        end
      end
      if ((!bvalid || bready) && $urandom_range(99) < slave_answer_percent[PORT]) begin
        int index;
        index = pick_due(write_jobs);
        if (index >= 0) begin
          bvalid <= 1'b1;
          bid <= write_jobs[index].id;
          b_addr <= write_jobs[index].addr;
          bresp <= pick_resp();
          write_jobs.delete(index);
        end
      end

      // Ready for the next cycle; in W-after-AW mode a beat waits for its AW
      arready <= ($urandom_range(99) < slave_ar_ready[PORT]);
      awready <= ($urandom_range(99) < slave_aw_ready[PORT]);
      wready <= ($urandom_range(
          99
      ) < slave_w_ready[PORT]) && (!slave_w_after_aw[PORT] || aw_taken > w_taken);
    end
  end

endmodule
