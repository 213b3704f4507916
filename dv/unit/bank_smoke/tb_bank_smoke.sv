// Short directed run of one bank against a lane memory and a host stand-in
module tb_bank_smoke;
  import akm_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 200000;
  localparam int unsigned LANE_LATENCY = 12;
  localparam int unsigned SNOOP_LATENCY = 6;
  localparam int unsigned GOACK_LATENCY = 4;

  logic clk;
  logic rst_n;
  int unsigned cycle_count;
  int unsigned error_count;
  string test_name;

  akm_cfg_if cfg ();
  akm_line_req_if req ();
  akm_bank_hold_if hold ();
  akm_dev_rsp_if dev_rsp ();
  akm_host_bank_if host ();
  akm_lane_if lane ();
  akm_wbb_query_if wbb ();
  akm_bank_stat_if stat ();
  akm_fault_if fault ();
  akm_flip_if flip ();

  // No bias flips here
  assign flip.fence_valid = 1'b0;
  assign flip.fence_page = '0;
  assign flip.wake = 1'b0;
  assign flip.wake_failed = 1'b0;
  assign flip.wake_to_device = 1'b0;
  assign flip.req_refused = 1'b0;
  assign flip.req_ready = 1'b1;

  akm_bank #(
      .BANK_ID(0)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .req(req),
      .hold(hold),
      .dev_rsp(dev_rsp),
      .host(host),
      .lane(lane),
      .wbb(wbb),
      .stat(stat),
      .fault(fault),
      .flip(flip)
  );

  // Clock, reset and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > CYCLE_LIMIT) begin
      $display("ERROR: cycle watchdog expired after %0d cycles", cycle_count);
      $finish;
    end
  end

  // Reference memory: the last value written to every line
  logic [DATA_W-1:0] ref_mem[logic [LINE_ADDR_W-1:0]];

  function automatic logic [DATA_W-1:0] initial_pattern(input logic [LINE_ADDR_W-1:0] line);
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W / 32; i++) begin
      value[32*i+:32] = line ^ (32'h9e37_0000 + 32'(i));
    end
    return value;
  endfunction

  function automatic logic [DATA_W-1:0] ref_read(input logic [LINE_ADDR_W-1:0] line);
    return ref_mem.exists(line) ? ref_mem[line] : initial_pattern(line);
  endfunction

  function automatic logic [DATA_W-1:0] merge(
      input logic [DATA_W-1:0] base, input logic [DATA_W-1:0] update, input logic [STRB_W-1:0] be);
    logic [DATA_W-1:0] result;
    for (int i = 0; i < STRB_W; i++) begin
      result[8*i+:8] = be[i] ? update[8*i+:8] : base[8*i+:8];
    end
    return result;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] bank0_line(input int unsigned set,
                                                        input int unsigned tag);
    return line_of(2'd0, BANK_SET_W'(set), BANK_TAG_W'(tag));
  endfunction

  // Lane memory with a fixed latency, error lines and a write log
  logic [DATA_W-1:0] lane_mem[logic [LINE_ADDR_W-1:0]];
  bit lane_error_line[logic [LINE_ADDR_W-1:0]];
  int unsigned lane_reads;
  int unsigned lane_writes;
  int unsigned lane_reads_taken;
  bit lane_hold_reads;
  logic [TENANT_W-1:0] lane_write_tenant[logic [LINE_ADDR_W-1:0]];
  akm_lane_req_t lane_pending[$];
  int unsigned lane_due[$];

  bit lane_hold_writes;
  akm_lane_req_t lane_held_writes[$];

  assign lane.req_ready = rst_n;
  assign lane.busy = '0;

  function automatic akm_lane_rsp_t lane_answer(input akm_lane_req_t access);
    akm_lane_rsp_t answer;
    answer = '0;
    answer.write = access.write;
    answer.tag = access.tag;
    answer.err = lane_error_line.exists(access.line);
    if (access.write) begin
      lane_writes++;
      if (!answer.err) begin
        lane_mem[access.line] = access.data;
      end
    end else begin
      lane_reads++;
      answer.data = lane_mem.exists(access.line) ? lane_mem[access.line] :
          initial_pattern(access.line);
    end
    return answer;
  endfunction

  // Write-back buffer query: every cycle one write that the lane holds, whose entry must
  // still be in the buffer in that cycle; busy comes back a cycle later
  logic wbb_query_valid;
  logic [LINE_ADDR_W-1:0] wbb_query_line;
  logic wbb_query_sent;
  logic [LINE_ADDR_W-1:0] wbb_query_sent_line;
  int unsigned wbb_queries_busy;

  assign wbb.valid = wbb_query_valid;
  assign wbb.line  = wbb_query_line;

  function automatic bit lane_write_held(output logic [LINE_ADDR_W-1:0] line);
    akm_lane_req_t writes[$];
    foreach (lane_pending[i]) if (lane_pending[i].write) writes.push_back(lane_pending[i]);
    foreach (lane_held_writes[i]) writes.push_back(lane_held_writes[i]);
    line = '0;
    if (writes.size() == 0) return 1'b0;
    line = writes[cycle_count%writes.size()].line;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    logic [LINE_ADDR_W-1:0] line;
    if (!rst_n) begin
      wbb_query_valid <= 1'b0;
      wbb_query_sent  <= 1'b0;
    end else begin
      wbb_query_valid <= lane_write_held(line);
      wbb_query_line <= line;
      wbb_query_sent <= wbb_query_valid;
      wbb_query_sent_line <= wbb_query_line;
      if (wbb_query_sent && wbb.busy !== 1'b1) begin
        $display("ERROR: wbb.busy low for line %h while the lane held its write",
                 wbb_query_sent_line);
        error_count++;
      end else if (!wbb_query_sent && wbb.busy !== 1'b0) begin
        $display("ERROR: wbb.busy not low with no query");
        error_count++;
      end
      if (wbb_query_sent) wbb_queries_busy++;
    end
  end

  always @(posedge clk) begin
    lane.rsp_valid <= 1'b0;
    if (!rst_n) begin
      lane_pending.delete();
      lane_due.delete();
      lane_held_writes.delete();
    end else begin
      if (lane.req_valid && lane.req_ready) begin
        lane_pending.push_back(lane.req);
        lane_due.push_back(cycle_count + LANE_LATENCY);
        if (lane.req.write) begin
          lane_write_tenant[lane.req.line] = lane.req.tenant;
        end else begin
          lane_reads_taken++;
        end
      end
      // Held writes step aside so that reads behind them still complete
      if (lane_pending.size() != 0 && lane_due[0] <= cycle_count && !lane_hold_reads &&
          lane_pending[0].write && lane_hold_writes) begin
        lane_held_writes.push_back(lane_pending.pop_front());
        void'(lane_due.pop_front());
      end else if (lane_pending.size() != 0 && lane_due[0] <= cycle_count && !lane_hold_reads) begin
        void'(lane_due.pop_front());
        lane.rsp <= lane_answer(lane_pending.pop_front());
        lane.rsp_valid <= 1'b1;
      end else if (lane_held_writes.size() != 0 && !lane_hold_writes) begin
        lane.rsp <= lane_answer(lane_held_writes.pop_front());
        lane.rsp_valid <= 1'b1;
      end
    end
  end

  // Host stand-in: takes grants, answers snoops from its own line states,
  // sends GoAck after every GO
  typedef enum {
    HOST_I,
    HOST_S,
    HOST_E,
    HOST_M
  } host_state_e;

  host_state_e host_state[logic [LINE_ADDR_W-1:0]];
  logic [DATA_W-1:0] host_data[logic [LINE_ADDR_W-1:0]];
  akm_host_grant_t grants[$];
  akm_d2h_snp_t snoop_pending[$];
  int unsigned snoop_due[$];
  logic [LINE_ADDR_W-1:0] goack_pending[$];
  int unsigned goack_due[$];
  int unsigned snoops_seen;
  int unsigned stray_goacks;
  logic [LINE_ADDR_W-1:0] stray_goack_line;

  assign host.grant_ready = rst_n;
  assign host.snoop_ready = rst_n;

  always @(posedge clk) begin
    host.snoop_done_valid <= 1'b0;
    host.goack_valid <= 1'b0;
    if (!rst_n) begin
      grants.delete();
      snoop_pending.delete();
      snoop_due.delete();
      goack_pending.delete();
      goack_due.delete();
    end else begin
      if (host.grant_valid && host.grant_ready) begin
        grants.push_back(host.grant);
        if (host.grant.opcode == DRSP_GO_S || host.grant.opcode == DRSP_GO_E) begin
          host_state[host.grant.line] = (host.grant.opcode == DRSP_GO_S) ? HOST_S : HOST_E;
          host_data[host.grant.line]  = host.grant.data;
          goack_pending.push_back(host.grant.line);
          goack_due.push_back(cycle_count + GOACK_LATENCY);
        end
      end
      if (host.snoop_valid && host.snoop_ready) begin
        snoops_seen++;
        snoop_pending.push_back(host.snoop);
        snoop_due.push_back(cycle_count + SNOOP_LATENCY);
      end
      if (goack_pending.size() != 0 && goack_due[0] <= cycle_count) begin
        host.goack_valid <= 1'b1;
        host.goack_line  <= goack_pending.pop_front();
        void'(goack_due.pop_front());
      end else if (stray_goacks != 0) begin
        host.goack_valid <= 1'b1;
        host.goack_line  <= stray_goack_line;
        stray_goacks--;
      end
      if (snoop_pending.size() != 0 && snoop_due[0] <= cycle_count) begin
        akm_d2h_snp_t snoop;
        akm_snoop_done_t result;
        host_state_e held;
        snoop = snoop_pending.pop_front();
        void'(snoop_due.pop_front());
        held = host_state.exists(snoop.line) ? host_state[snoop.line] : HOST_I;
        result = '0;
        result.line = snoop.line;
        result.dirty = held == HOST_M;
        result.data = (held == HOST_M) ? host_data[snoop.line] : '0;
        if (snoop.opcode == DSNP_DATA && held != HOST_I) begin
          result.state_shared = 1'b1;
          host_state[snoop.line] = HOST_S;
        end else begin
          host_state[snoop.line] = HOST_I;
        end
        host.snoop_done <= result;
        host.snoop_done_valid <= 1'b1;
      end
    end
  end

  // Device answers, keyed by port and tag
  typedef struct {
    bit err;
    logic [DATA_W-1:0] data;
  } dev_answer_t;

  dev_answer_t read_answers [int];
  dev_answer_t write_answers[int];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_DEV_PORTS; p++) begin
        if (dev_rsp.rd_valid[p]) begin
          int key;
          key = p * 64 + int'(dev_rsp.rd[p].tag);
          if (read_answers.exists(key)) begin
            $display("ERROR: second read answer for port %0d tag %0d", p, dev_rsp.rd[p].tag);
            error_count++;
          end
          read_answers[key] = '{dev_rsp.rd[p].err, dev_rsp.rd[p].data};
        end
        if (dev_rsp.wr_valid[p]) begin
          int key;
          key = p * 64 + int'(dev_rsp.wr[p].tag);
          if (write_answers.exists(key)) begin
            $display("ERROR: second write answer for port %0d tag %0d", p, dev_rsp.wr[p].tag);
            error_count++;
          end
          write_answers[key] = '{dev_rsp.wr[p].err, '0};
        end
      end
    end
  end

  // Faults and probe completions
  akm_fault_t faults[$];
  int unsigned probes_done;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fault.valid) begin
        faults.push_back(fault.fault);
      end
      if (stat.probe_done) begin
        probes_done++;
      end
    end
  end

  // Request driver
  // Driven at the falling edge; ready seen there is taken at the next rise
  task automatic send(input akm_line_req_t request);
    @(negedge clk);
    req.req   = request;
    req.valid = 1'b1;
    #0;
    while (!req.ready) begin
      @(negedge clk);
    end
    @(posedge clk);
    @(negedge clk);
    req.valid = 1'b0;
  endtask

  // Back-to-back requests with valid held high; returns the cycles taken
  task automatic send_stream(input akm_line_req_t requests[$], output int unsigned cycles);
    int unsigned start;
    @(negedge clk);
    start = cycle_count;
    foreach (requests[i]) begin
      req.req   = requests[i];
      req.valid = 1'b1;
      #0;
      while (!req.ready) begin
        @(negedge clk);
      end
      @(negedge clk);
    end
    req.valid = 1'b0;
    cycles = cycle_count - start;
  endtask

  task automatic dev_write(input int port, input int tag, input logic [LINE_ADDR_W-1:0] line,
                           input logic [STRB_W-1:0] be, input logic [DATA_W-1:0] data);
    akm_line_req_t request;
    request = '0;
    request.op = OP_DEV_WR;
    request.src = SRC_W'(port);
    request.line = line;
    request.tenant = 4'd1;
    request.tag = REQ_TAG_W'(tag);
    request.be = be;
    request.data = data;
    send(request);
  endtask

  task automatic dev_read(input int port, input int tag, input logic [LINE_ADDR_W-1:0] line);
    akm_line_req_t request;
    request = '0;
    request.op = OP_DEV_RD;
    request.src = SRC_W'(port);
    request.line = line;
    request.tenant = 4'd1;
    request.tag = REQ_TAG_W'(tag);
    send(request);
  endtask

  task automatic host_request(input akm_op_e op, input logic [LINE_ADDR_W-1:0] line,
                              input logic [STRB_W-1:0] be, input logic [DATA_W-1:0] data);
    akm_line_req_t request;
    request = '0;
    request.op = op;
    request.src = SRC_HOST;
    request.line = line;
    request.tenant = 4'd2;
    request.be = be;
    request.data = data;
    send(request);
  endtask

  task automatic wait_write(input int port, input int tag, input bit expect_err);
    int key;
    key = port * 64 + tag;
    while (!write_answers.exists(
        key
    )) begin
      @(posedge clk);
    end
    if (write_answers[key].err != expect_err) begin
      $display("ERROR: write port %0d tag %0d err %0d, expected %0d", port, tag,
               write_answers[key].err, expect_err);
      error_count++;
    end
    write_answers.delete(key);
  endtask

  task automatic wait_read(input int port, input int tag, input bit expect_err,
                           input logic [DATA_W-1:0] expected);
    int key;
    key = port * 64 + tag;
    while (!read_answers.exists(
        key
    )) begin
      @(posedge clk);
    end
    if (read_answers[key].err != expect_err) begin
      $display("ERROR: read port %0d tag %0d err %0d, expected %0d", port, tag,
               read_answers[key].err, expect_err);
      error_count++;
    end else if (!expect_err && read_answers[key].data !== expected) begin
      $display("ERROR: read port %0d tag %0d data mismatch", port, tag);
      $display("  got      %h", read_answers[key].data[127:0]);
      $display("  expected %h", expected[127:0]);
      error_count++;
    end
    read_answers.delete(key);
  endtask

  task automatic wait_grant(input akm_drsp_e opcode, input logic [LINE_ADDR_W-1:0] line,
                            input bit check_data, input logic [DATA_W-1:0] expected);
    akm_host_grant_t answer;
    while (grants.size() == 0) begin
      @(posedge clk);
    end
    answer = grants.pop_front();
    if (answer.opcode != opcode || answer.line != line) begin
      $display("ERROR: grant %s line %h, expected %s line %h", answer.opcode.name(), answer.line,
               opcode.name(), line);
      error_count++;
    end else if (check_data && answer.data !== expected) begin
      $display("ERROR: grant data mismatch for line %h", line);
      error_count++;
    end
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Directed steps
  task automatic run_smoke();
    logic [LINE_ADDR_W-1:0] line_a;
    logic [LINE_ADDR_W-1:0] line_c;
    logic [LINE_ADDR_W-1:0] line_d;
    logic [LINE_ADDR_W-1:0] line_e;
    logic [LINE_ADDR_W-1:0] line_f;
    logic [LINE_ADDR_W-1:0] line_g;
    logic [DATA_W-1:0] value;
    logic [STRB_W-1:0] be;
    int unsigned writes_before;

    line_a = bank0_line(5, 1);
    line_c = bank0_line(6, 2);
    line_d = bank0_line(7, 3);
    line_e = bank0_line(8, 4);
    line_f = bank0_line(9, 5);
    line_g = bank0_line(10, 6);

    // Full-line write allocates without a fill, then hits
    value  = {16{32'hA5A5_0001}};
    dev_write(0, 1, line_a, '1, value);
    ref_mem[line_a] = value;
    wait_write(0, 1, 1'b0);
    dev_read(1, 2, line_a);
    wait_read(1, 2, 1'b0, ref_read(line_a));
    if (lane_reads != 0) begin
      $display("ERROR: full-line write caused %0d lane reads", lane_reads);
      error_count++;
    end

    // Read miss fills from memory, then a partial write hits
    dev_read(2, 3, line_c);
    wait_read(2, 3, 1'b0, ref_read(line_c));
    be = 64'h0000_0000_0000_FF0F;
    value = {16{32'h1234_5678}};
    dev_write(2, 4, line_c, be, value);
    ref_mem[line_c] = merge(ref_read(line_c), value, be);
    wait_write(2, 4, 1'b0);
    dev_read(3, 5, line_c);
    wait_read(3, 5, 1'b0, ref_read(line_c));

    // Partial write miss: fill, then merge
    be = 64'hF000_0000_0000_0001;
    value = {16{32'hCAFE_F00D}};
    dev_write(3, 6, line_d, be, value);
    ref_mem[line_d] = merge(ref_read(line_d), value, be);
    wait_write(3, 6, 1'b0);
    dev_read(0, 7, line_d);
    wait_read(0, 7, 1'b0, ref_read(line_d));

    // Back-to-back hits to different lines
    dev_read(0, 8, line_a);
    dev_read(1, 9, line_c);
    dev_read(2, 10, line_d);
    wait_read(0, 8, 1'b0, ref_read(line_a));
    wait_read(1, 9, 1'b0, ref_read(line_c));
    wait_read(2, 10, 1'b0, ref_read(line_d));

    // Secondary misses to one line keep their order
    be = 64'h0000_0000_0000_00F0;
    value = {16{32'h0BAD_BEEF}};
    dev_read(0, 11, line_g);
    dev_write(1, 12, line_g, be, value);
    dev_read(2, 13, line_g);
    wait_read(0, 11, 1'b0, ref_read(line_g));
    ref_mem[line_g] = merge(ref_read(line_g), value, be);
    wait_write(1, 12, 1'b0);
    wait_read(2, 13, 1'b0, ref_read(line_g));

    // Seventeen dirty lines in one set force a write-back of a victim
    writes_before = lane_writes;
    for (int i = 0; i < 17; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      line  = bank0_line(20, 100 + i);
      value = {16{32'(line) ^ 32'h5555_0000}};
      dev_write(i % 4, 20 + i, line, '1, value);
      ref_mem[line] = value;
      wait_write(i % 4, 20 + i, 1'b0);
    end
    wait_cycles(100);
    if (lane_writes == writes_before) begin
      $display("ERROR: no write-back after filling a set with dirty lines");
      error_count++;
    end
    foreach (lane_mem[line]) begin
      if (lane_mem[line] !== ref_read(line)) begin
        $display("ERROR: memory line %h holds stale data after write-back", line);
        error_count++;
      end
    end
    for (int i = 0; i < 17; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      line = bank0_line(20, 100 + i);
      dev_read(i % 4, 40 + i, line);
      wait_read(i % 4, 40 + i, 1'b0, ref_read(line));
    end

    // Host RdShared of a bank-dirty line: GO_S with the bank's data
    host_request(OP_H_RDSHARED, line_a, '0, '0);
    wait_grant(DRSP_GO_S, line_a, 1'b1, ref_read(line_a));

    // Host RdShared miss: data from memory, no allocation
    host_request(OP_H_RDSHARED, line_e, '0, '0);
    wait_grant(DRSP_GO_S, line_e, 1'b1, ref_read(line_e));
    wait_cycles(20);

    // Device write to a line the host shares: BISnpInv first
    be = '1;
    value = {16{32'hFEED_0005}};
    dev_write(1, 60, line_e, be, value);
    ref_mem[line_e] = value;
    wait_write(1, 60, 1'b0);
    if (snoops_seen == 0 || host_state[line_e] != HOST_I) begin
      $display("ERROR: device write to a host-shared line did not snoop it");
      error_count++;
    end
    dev_read(2, 61, line_e);
    wait_read(2, 61, 1'b0, ref_read(line_e));

    // Host RdOwn of a bank-dirty line, then DirtyEvict of new data
    host_request(OP_H_RDOWN, line_c, '0, '0);
    wait_grant(DRSP_GO_E, line_c, 1'b1, ref_read(line_c));
    wait_cycles(20);
    value = {16{32'hD1D1_0007}};
    host_state[line_c] = HOST_I;
    host_request(OP_H_DIRTYEVICT, line_c, '1, value);
    ref_mem[line_c] = value;
    wait_grant(DRSP_CMP, line_c, 1'b0, '0);
    dev_read(3, 62, line_c);
    wait_read(3, 62, 1'b0, ref_read(line_c));

    // Fill error gives SLVERR and a fault
    lane_error_line[line_f] = 1'b1;
    dev_read(0, 63, line_f);
    wait_read(0, 63, 1'b1, '0);
    wait_cycles(10);
    if (faults.size() == 0 || faults[$].kind != FLT_FILL_ERR || faults[$].line != line_f) begin
      $display("ERROR: fill error did not log FLT_FILL_ERR");
      error_count++;
    end

    // Flush probe writes a dirty line back and reports once its B is in
    host_request(OP_H_CLEANEVICT, line_a, '0, '0);
    wait_grant(DRSP_CMP, line_a, 1'b0, '0);
    begin
      akm_line_req_t probe;
      probe = '0;
      probe.op = OP_PRB_FLUSH_LINE;
      probe.src = SRC_PROBE;
      probe.line = line_d;
      send(probe);
    end
    wait_cycles(60);
    if (probes_done != 1) begin
      $display("ERROR: flush probe completions %0d, expected 1", probes_done);
      error_count++;
    end
    if (!lane_mem.exists(line_d) || lane_mem[line_d] !== ref_read(line_d)) begin
      $display("ERROR: flush probe did not write line %h back", line_d);
      error_count++;
    end
  endtask

  // Full-line write hits take one slot each, partial ones two
  task automatic run_write_rate();
    akm_line_req_t requests[$];
    int unsigned full_cycles;
    int unsigned partial_cycles;
    logic [DATA_W-1:0] value;

    for (int i = 0; i < 32; i++) begin
      value = {16{32'(i) ^ 32'h3C3C_0000}};
      dev_write(i % 4, i, bank0_line(100 + i * 3, 9), '1, value);
      ref_mem[bank0_line(100+i*3, 9)] = value;
      wait_write(i % 4, i, 1'b0);
    end
    wait_cycles(20);

    for (int i = 0; i < 32; i++) begin
      akm_line_req_t request;
      request = '0;
      request.op = OP_DEV_WR;
      request.src = SRC_W'(i % 4);
      request.line = bank0_line(100 + i * 3, 9);
      request.tenant = 4'd1;
      request.tag = REQ_TAG_W'(i);
      request.be = '1;
      request.data = {16{32'(i) ^ 32'h7E7E_0000}};
      ref_mem[request.line] = request.data;
      requests.push_back(request);
    end
    send_stream(requests, full_cycles);
    for (int i = 0; i < 32; i++) wait_write(i % 4, i, 1'b0);

    foreach (requests[i]) begin
      requests[i].be = 64'h0000_0000_0000_00FF;
      requests[i].data = {16{32'(i) ^ 32'h1111_0000}};
      ref_mem[requests[i].line] =
          merge(ref_read(requests[i].line), requests[i].data, requests[i].be);
    end
    send_stream(requests, partial_cycles);
    for (int i = 0; i < 32; i++) wait_write(i % 4, i, 1'b0);

    $display("32 full-line write hits in %0d cycles, 32 partial in %0d", full_cycles,
             partial_cycles);
    if (full_cycles > 36) begin
      $display("ERROR: full-line writes took %0d cycles for 32, expected one per cycle",
               full_cycles);
      error_count++;
    end
    if (partial_cycles < 62) begin
      $display("ERROR: partial writes took only %0d cycles for 32", partial_cycles);
      error_count++;
    end
    for (int i = 0; i < 32; i++) begin
      dev_read(i % 4, 32 + i, requests[i].line);
      wait_read(i % 4, 32 + i, 1'b0, ref_read(requests[i].line));
    end
  endtask

  // A hundred read misses in flight at once, and write-backs that carry the
  // tenant of their line
  // Many reads to one line whose fill is held fill the replay queue; the bank
  // must stop taking requests at its limit and answer them all afterwards
  task automatic run_replay_full();
    akm_line_req_t requests[$];
    int unsigned cycles;
    logic [LINE_ADDR_W-1:0] line;

    line = bank0_line(300, 7);
    lane_hold_reads = 1'b1;
    for (int i = 0; i < 60; i++) begin
      akm_line_req_t request;
      request = '0;
      request.op = OP_DEV_RD;
      request.src = SRC_W'(i % 4);
      request.line = line;
      request.tenant = 4'd4;
      request.tag = REQ_TAG_W'(i / 4);
      requests.push_back(request);
    end
    fork
      send_stream(requests, cycles);
      begin
        wait_cycles(120);
        lane_hold_reads = 1'b0;
      end
    join
    for (int i = 0; i < 60; i++) begin
      wait_read(i % 4, i / 4, 1'b0, ref_read(line));
    end
  endtask

  task automatic run_many_misses();
    akm_line_req_t requests[$];
    int unsigned cycles;
    int unsigned evicted;
    logic [LINE_ADDR_W-1:0] line;

    lane_hold_reads = 1'b1;
    for (int i = 0; i < 100; i++) begin
      akm_line_req_t request;
      request = '0;
      request.op = OP_DEV_RD;
      request.src = SRC_W'(i % 4);
      request.line = bank0_line(200 + i, 11);
      request.tenant = 4'd5;
      request.tag = REQ_TAG_W'(i / 4);
      requests.push_back(request);
    end
    send_stream(requests, cycles);
    wait_cycles(50);
    if (lane_reads_taken != 100) begin
      $display("ERROR: %0d fill reads in flight for 100 misses", lane_reads_taken);
      error_count++;
    end
    lane_hold_reads = 1'b0;
    for (int i = 0; i < 100; i++) begin
      wait_read(i % 4, i / 4, 1'b0, ref_read(requests[i].line));
    end

    // Tenant 3 owns dirty lines in one set, tenant 6 pushes them out
    for (int i = 0; i < 16; i++) begin
      akm_line_req_t request;
      request = '0;
      request.op = OP_DEV_WR;
      request.src = SRC_W'(0);
      request.line = bank0_line(400, 20 + i);
      request.tenant = 4'd3;
      request.tag = REQ_TAG_W'(i);
      request.be = '1;
      request.data = {16{32'(request.line)}};
      send(request);
      wait_write(0, i, 1'b0);
    end
    requests.delete();
    for (int i = 0; i < 16; i++) begin
      akm_line_req_t request;
      request = '0;
      request.op = OP_DEV_WR;
      request.src = SRC_W'(1);
      request.line = bank0_line(400, 60 + i);
      request.tenant = 4'd6;
      request.tag = REQ_TAG_W'(i);
      request.be = '1;
      requests.push_back(request);
    end
    send_stream(requests, cycles);
    for (int i = 0; i < 16; i++) wait_write(1, i, 1'b0);
    wait_cycles(100);
    // Pseudo-LRU may keep a few old lines, so count the ones that left
    evicted = 0;
    for (int i = 0; i < 16; i++) begin
      line = bank0_line(400, 20 + i);
      if (lane_write_tenant.exists(line)) begin
        evicted++;
        if (lane_write_tenant[line] != 4'd3) begin
          $display("ERROR: write-back of line %h carried tenant %0d, expected 3", line,
                   lane_write_tenant[line]);
          error_count++;
        end
      end
    end
    $display("%0d of 16 dirty lines of tenant 3 written back", evicted);
    if (evicted < 8) begin
      $display("ERROR: only %0d write-backs after 16 new lines in a full set", evicted);
      error_count++;
    end
  endtask

  // Host paths: a device read of a line the host holds modified takes the
  // snoop data without a memory read, and a full filter set is evicted for
  // two host reads in a row
  task automatic run_host_paths();
    logic [LINE_ADDR_W-1:0] line;
    logic [DATA_W-1:0] value;
    int unsigned reads_before;
    int unsigned snoops_before;
    int unsigned writes_before;

    line = bank0_line(50, 1);
    host_request(OP_H_RDOWN, line, '0, '0);
    wait_grant(DRSP_GO_E, line, 1'b1, ref_read(line));
    wait_cycles(20);
    value = {16{32'hD00D_0001}};
    host_state[line] = HOST_M;
    host_data[line] = value;
    ref_mem[line] = value;
    reads_before = lane_reads;
    dev_read(0, 1, line);
    wait_read(0, 1, 1'b0, ref_read(line));
    if (lane_reads != reads_before) begin
      $display("ERROR: device read after dirty snoop data read memory");
      error_count++;
    end
    writes_before = lane_writes;
    begin
      akm_line_req_t probe;
      probe = '0;
      probe.op = OP_PRB_FLUSH_LINE;
      probe.src = SRC_PROBE;
      probe.line = line;
      send(probe);
    end
    wait_cycles(60);
    if (lane_writes != writes_before + 1 || lane_mem[line] !== value) begin
      $display("ERROR: snooped dirty line was not kept dirty in the bank");
      error_count++;
    end

    // A host RdOwn moves the dirty bank copy to the write-back buffer; the
    // host drops the clean line, and the device read's clean snoop answer
    // must send it to the buffer rather than to stale memory
    line  = bank0_line(55, 2);
    value = {16{32'hB0B0_0002}};
    dev_write(1, 2, line, '1, value);
    ref_mem[line] = value;
    wait_write(1, 2, 1'b0);
    lane_hold_writes = 1'b1;
    host_request(OP_H_RDOWN, line, '0, '0);
    wait_grant(DRSP_GO_E, line, 1'b1, ref_read(line));
    wait_cycles(20);
    host_state[line] = HOST_I;
    reads_before = lane_reads_taken;
    dev_read(2, 3, line);
    wait_read(2, 3, 1'b0, ref_read(line));
    if (lane_reads_taken != reads_before) begin
      $display("ERROR: read after a clean snoop went to memory with the line in the buffer");
      error_count++;
    end
    lane_hold_writes = 1'b0;
    wait_cycles(40);

    // A device partial write to a line the host holds modified: the snoop
    // data becomes the bank's line and the write merges over it, with no
    // memory read. The line's own write-back is held at the lane meanwhile.
    line  = bank0_line(57, 3);
    value = {16{32'hC0C0_0003}};
    dev_write(3, 4, line, '1, value);
    ref_mem[line] = value;
    wait_write(3, 4, 1'b0);
    lane_hold_writes = 1'b1;
    host_request(OP_H_RDOWN, line, '0, '0);
    wait_grant(DRSP_GO_E, line, 1'b1, ref_read(line));
    wait_cycles(20);
    value = {16{32'h7777_0003}};
    host_state[line] = HOST_M;
    host_data[line] = value;
    ref_mem[line] = value;
    reads_before = lane_reads_taken;
    value = {16{32'h1212_3434}};
    dev_write(0, 5, line, 64'h0000_0000_00FF_0000, value);
    ref_mem[line] = merge(ref_read(line), value, 64'h0000_0000_00FF_0000);
    wait_write(0, 5, 1'b0);
    dev_read(1, 6, line);
    wait_read(1, 6, 1'b0, ref_read(line));
    if (lane_reads_taken != reads_before) begin
      $display("ERROR: write over dirty snoop data read memory");
      error_count++;
    end
    lane_hold_writes = 1'b0;
    wait_cycles(40);

    // Sixteen host-shared lines fill one filter set
    for (int i = 0; i < 16; i++) begin
      line = bank0_line(60, 30 + i);
      host_request(OP_H_RDSHARED, line, '0, '0);
      wait_grant(DRSP_GO_S, line, 1'b1, ref_read(line));
    end
    wait_cycles(20);
    snoops_before = snoops_seen;
    host_request(OP_H_RDSHARED, bank0_line(60, 90), '0, '0);
    host_request(OP_H_RDOWN, bank0_line(60, 91), '0, '0);
    wait_grant(DRSP_GO_S, bank0_line(60, 90), 1'b1, ref_read(bank0_line(60, 90)));
    wait_grant(DRSP_GO_E, bank0_line(60, 91), 1'b1, ref_read(bank0_line(60, 91)));
    wait_cycles(20);
    if (snoops_seen != snoops_before + 2) begin
      $display("ERROR: %0d filter evictions for two new host lines, expected 2",
               snoops_seen - snoops_before);
      error_count++;
    end
  endtask

  // Fault reports from three sources at once: failed fills, failed
  // write-backs returned back to back, and a GoAck the bank never asked for
  // in every cycle. Every fault must come out exactly once.
  task automatic run_fault_burst();
    localparam int unsigned FILLS = 8;
    localparam int unsigned WRITE_BACKS = 8;
    localparam int unsigned STRAY = 40;
    logic [LINE_ADDR_W-1:0] fill_lines[FILLS];
    logic [LINE_ADDR_W-1:0] wb_lines[WRITE_BACKS];
    int unsigned seen_fill[logic [LINE_ADDR_W-1:0]];
    int unsigned seen_wb[logic [LINE_ADDR_W-1:0]];
    int unsigned seen_stray;

    // Dirty lines whose write-backs will fail, flushed while writes are held
    for (int i = 0; i < WRITE_BACKS; i++) begin
      wb_lines[i] = bank0_line(300 + i, 7);
      lane_error_line[wb_lines[i]] = 1'b1;
      dev_write(i % 4, i, wb_lines[i], '1, {16{32'(i) ^ 32'hE44E_0000}});
      wait_write(i % 4, i, 1'b0);
    end
    lane_hold_writes = 1'b1;
    for (int i = 0; i < WRITE_BACKS; i++) begin
      akm_line_req_t probe;
      probe = '0;
      probe.op = OP_PRB_FLUSH_LINE;
      probe.src = SRC_PROBE;
      probe.line = wb_lines[i];
      send(probe);
    end

    // Failed fills, held at the lane
    lane_hold_reads = 1'b1;
    for (int i = 0; i < FILLS; i++) begin
      fill_lines[i] = bank0_line(320 + i, 7);
      lane_error_line[fill_lines[i]] = 1'b1;
      dev_read(i % 4, 16 + i, fill_lines[i]);
    end
    wait_cycles(40);
    if (faults.size() != 0) begin
      $display("ERROR: %0d faults before any lane answer", faults.size());
      error_count++;
    end

    // Release everything together with a stream of stray GoAcks
    stray_goack_line = bank0_line(340, 7);
    stray_goacks = STRAY;
    lane_hold_reads = 1'b0;
    lane_hold_writes = 1'b0;
    for (int i = 0; i < FILLS; i++) begin
      wait_read(i % 4, 16 + i, 1'b1, '0);
    end
    wait_cycles(200);

    seen_stray = 0;
    foreach (faults[i]) begin
      if (faults[i].source != FSRC_BANK0) begin
        $display("ERROR: fault with source %0d", faults[i].source);
        error_count++;
      end
      case (faults[i].kind)
        FLT_FILL_ERR: seen_fill[faults[i].line]++;
        FLT_WB_ERR:   seen_wb[faults[i].line]++;
        FLT_HOST_UNEXPECTED: begin
          if (faults[i].line == stray_goack_line) seen_stray++;
        end
        default: begin
          $display("ERROR: unexpected fault %s", faults[i].kind.name());
          error_count++;
        end
      endcase
    end
    foreach (fill_lines[i]) begin
      if (!seen_fill.exists(fill_lines[i]) || seen_fill[fill_lines[i]] != 1) begin
        $display("ERROR: fill error of line %h reported %0d times", fill_lines[i],
                 seen_fill.exists(fill_lines[i]) ? seen_fill[fill_lines[i]] : 0);
        error_count++;
      end
    end
    foreach (wb_lines[i]) begin
      if (!seen_wb.exists(wb_lines[i]) || seen_wb[wb_lines[i]] != 1) begin
        $display("ERROR: write-back error of line %h reported %0d times", wb_lines[i],
                 seen_wb.exists(wb_lines[i]) ? seen_wb[wb_lines[i]] : 0);
        error_count++;
      end
    end
    if (seen_stray != STRAY) begin
      $display("ERROR: %0d HOST_UNEXPECTED faults for %0d stray GoAcks", seen_stray, STRAY);
      error_count++;
    end
    if (faults.size() != FILLS + WRITE_BACKS + STRAY) begin
      $display("ERROR: %0d faults, expected %0d", faults.size(), FILLS + WRITE_BACKS + STRAY);
      error_count++;
    end
    if (probes_done != WRITE_BACKS) begin
      $display("ERROR: %0d flush probes done, expected %0d", probes_done, WRITE_BACKS);
      error_count++;
    end
  endtask

  // Concurrent device traffic on a few sets, checked against the reference
  // memory as it stood when each request was accepted (the bank keeps
  // per-line order from acceptance on)
  task automatic run_device_mix(input int unsigned count);
    logic [LINE_ADDR_W-1:0] pool[48];
    bit tag_busy[NUM_DEV_PORTS][64];
    logic [DATA_W-1:0] expected[NUM_DEV_PORTS][64];
    bit is_read[NUM_DEV_PORTS][64];
    int unsigned issued;
    int unsigned answered;
    int unsigned reads_checked;

    for (int i = 0; i < 48; i++) begin
      pool[i] = bank0_line(30 + i % 2, 200 + i);
    end
    issued = 0;
    answered = 0;
    reads_checked = 0;
    fork
      begin
        while (issued < count) begin
          int port;
          int tag;
          akm_line_req_t request;
          port = $urandom_range(NUM_DEV_PORTS - 1);
          tag  = $urandom_range(63);
          if (tag_busy[port][tag]) begin
            @(posedge clk);
            continue;
          end
          request = '0;
          request.src = SRC_W'(port);
          request.tag = REQ_TAG_W'(tag);
          request.tenant = TENANT_W'($urandom_range(3));
          request.line = pool[$urandom_range(47)];
          if ($urandom_range(1) == 0) begin
            request.op = OP_DEV_RD;
          end else begin
            request.op = OP_DEV_WR;
            request.be = ($urandom_range(3) == 0) ? '1 : {$urandom(), $urandom()};
            for (int w = 0; w < DATA_W / 32; w++) begin
              request.data[32*w+:32] = $urandom();
            end
          end
          @(negedge clk);
          req.req   = request;
          req.valid = 1'b1;
          #0;
          while (!req.ready) begin
            @(negedge clk);
          end
          @(posedge clk);
          // Accepted at this edge: apply it to the reference
          tag_busy[port][tag] = 1'b1;
          is_read[port][tag]  = request.op == OP_DEV_RD;
          if (request.op == OP_DEV_RD) begin
            expected[port][tag] = ref_read(request.line);
          end else begin
            ref_mem[request.line] = merge(ref_read(request.line), request.data, request.be);
          end
          issued++;
          @(negedge clk);
          req.valid = 1'b0;
        end
      end
      begin
        while (answered < count) begin
          @(posedge clk);
          for (int p = 0; p < NUM_DEV_PORTS; p++) begin
            for (int t = 0; t < 64; t++) begin
              int key;
              key = p * 64 + t;
              if (tag_busy[p][t] && is_read[p][t] && read_answers.exists(key)) begin
                if (read_answers[key].err || read_answers[key].data !== expected[p][t]) begin
                  $display("ERROR: mixed read port %0d tag %0d wrong (err %0d) at %0d", p, t,
                           read_answers[key].err, cycle_count);
                  $display("  got      %h", read_answers[key].data[63:0]);
                  $display("  expected %h", expected[p][t][63:0]);
                  error_count++;
                end
                read_answers.delete(key);
                tag_busy[p][t] = 1'b0;
                answered++;
                reads_checked++;
              end else if (tag_busy[p][t] && !is_read[p][t] && write_answers.exists(key)) begin
                if (write_answers[key].err) begin
                  $display("ERROR: mixed write port %0d tag %0d answered with err", p, t);
                  error_count++;
                end
                write_answers.delete(key);
                tag_busy[p][t] = 1'b0;
                answered++;
              end
            end
          end
        end
      end
    join
    $display("device mix: %0d requests, %0d reads checked", count, reads_checked);
    wait_cycles(200);
    foreach (pool[i]) begin
      dev_read(0, 0, pool[i]);
      wait_read(0, 0, 1'b0, ref_read(pool[i]));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    cycle_count = 0;
    error_count = 0;
    req.valid = 1'b0;
    req.req = '0;
    host.snoop_done_valid = 1'b0;
    host.goack_valid = 1'b0;
    lane.rsp_valid = 1'b0;
    cfg.cfg = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      cfg.cfg.way_mask[t] = 16'hFFFF;
      cfg.cfg.mshr_max[t] = 8'd128;
    end
    cfg.cfg.way_mask[3] = 16'h00F0;
    cfg.cfg.mshr_min[1] = 8'd4;
    cfg.cfg.mshr_max[2] = 8'd6;
    lane_hold_reads = 1'b0;
    stray_goacks = 0;
    cfg.cfg.traffic_enable = 1'b1;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "smoke";
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (req.ready) begin
      $display("ERROR: req.ready high before init_done");
      error_count++;
    end
    while (!stat.init_done) begin
      @(posedge clk);
    end
    case (test_name)
      "smoke": run_smoke();
      "device_mix": run_device_mix(4000);
      "write_rate": run_write_rate();
      "many_misses": run_many_misses();
      "host_paths": run_host_paths();
      "fault_burst": run_fault_burst();
      "replay_full": run_replay_full();
      default: begin
        $display("ERROR: unknown test %s", test_name);
        error_count++;
      end
    endcase
    wait_cycles(20);
    $display("lane reads %0d, lane writes %0d, snoops %0d, probes done %0d, faults %0d",
             lane_reads, lane_writes, snoops_seen, probes_done, faults.size());
    $display("buffer queries of held writes %0d", wbb_queries_busy);
    if (error_count == 0) begin
      $display("%s finished after %0d cycles", test_name, cycle_count);
      $display("TEST PASSED");
    end else begin
      $display("ERROR: TEST FAILED %s with %0d errors", test_name, error_count);
    end
    $finish;
  end

endmodule
