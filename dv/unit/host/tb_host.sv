// Testbench for the host link agent: a host model on the link and four bank models.
module tb_host;
  import akm_pkg::*;

  localparam int unsigned PORTS = NUM_HOST_PORTS;
  localparam int unsigned BANKS = NUM_BANKS;
  localparam int unsigned LINE_POOL = 48;
  localparam logic [HOST_CREDIT_W-1:0] TX_CREDIT_MAX = '1;

  typedef logic [LINE_ADDR_W-1:0] line_t;

  // Expected bank request, entered when the host sends it
  typedef struct packed {
    akm_op_e op;
    logic [TENANT_W-1:0] tenant;
    logic write;
    logic [STRB_W-1:0] be;
    logic [DATA_W-1:0] data;
  } exp_req_t;

  // Expected host-side grant, entered when the bank hands it over
  typedef struct packed {
    akm_drsp_e opcode;
    logic [DATA_W-1:0] data;
  } exp_grant_t;

  // Expected snoop result, entered when the host answers
  typedef struct packed {
    logic shared;
    logic dirty;
    logic [DATA_W-1:0] data;
  } exp_done_t;

  typedef struct packed {
    logic [2:0] opcode;
    line_t line;
    logic [TENANT_W-1:0] tenant;
    logic use_credit;
  } host_req_t;

  typedef struct packed {
    logic kind;
    line_t line;
    logic [STRB_W-1:0] be;
    logic [DATA_W-1:0] data;
    logic use_credit;
    int unsigned ready_cycle;
  } host_dat_t;

  typedef struct packed {
    logic [1:0] opcode;
    logic dirty;
    line_t line;
    int unsigned ready_cycle;
  } host_rsp_t;

  typedef struct packed {
    akm_drsp_e opcode;
    line_t line;
    logic [DATA_W-1:0] data;
    int unsigned ready_cycle;
  } bank_answer_t;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    line_t line;
  } exp_fault_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned cycle_limit;
  int unsigned errors;
  string test_name;

  // Link
  logic [PORTS-1:0] hl_rx_req_valid;
  logic [PORTS-1:0][2:0] hl_rx_req_opcode;
  logic [PORTS-1:0][LINE_ADDR_W-1:0] hl_rx_req_line;
  logic [PORTS-1:0][TENANT_W-1:0] hl_rx_req_tenant;
  logic [PORTS-1:0] hl_rx_req_credit;
  logic [PORTS-1:0] hl_rx_rsp_valid;
  logic [PORTS-1:0][1:0] hl_rx_rsp_opcode;
  logic [PORTS-1:0] hl_rx_rsp_dirty;
  logic [PORTS-1:0][LINE_ADDR_W-1:0] hl_rx_rsp_line;
  logic [PORTS-1:0] hl_rx_dat_valid;
  logic [PORTS-1:0] hl_rx_dat_kind;
  logic [PORTS-1:0][LINE_ADDR_W-1:0] hl_rx_dat_line;
  logic [PORTS-1:0][STRB_W-1:0] hl_rx_dat_be;
  logic [PORTS-1:0][DATA_W-1:0] hl_rx_dat_data;
  logic [PORTS-1:0] hl_rx_dat_credit;
  logic [PORTS-1:0] hl_tx_rsp_valid;
  logic [PORTS-1:0][1:0] hl_tx_rsp_opcode;
  logic [PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_rsp_line;
  logic [PORTS-1:0] hl_tx_rsp_credit;
  logic [PORTS-1:0] hl_tx_dat_valid;
  logic [PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_dat_line;
  logic [PORTS-1:0][DATA_W-1:0] hl_tx_dat_data;
  logic [PORTS-1:0] hl_tx_dat_credit;
  logic [PORTS-1:0] hl_tx_snp_valid;
  logic [PORTS-1:0] hl_tx_snp_opcode;
  logic [PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_snp_line;
  logic [PORTS-1:0] hl_tx_snp_credit;

  // Bank side, flattened
  logic [BANKS-1:0] req_valid;
  logic [BANKS-1:0] req_ready;
  akm_line_req_t [BANKS-1:0] req;
  logic [BANKS-1:0] grant_valid;
  logic [BANKS-1:0] grant_ready;
  akm_host_grant_t [BANKS-1:0] grant;
  logic [BANKS-1:0] snoop_valid;
  logic [BANKS-1:0] snoop_ready;
  akm_d2h_snp_t [BANKS-1:0] snoop;
  logic [BANKS-1:0] goack_valid;
  line_t [BANKS-1:0] goack_line;
  logic [BANKS-1:0] done_valid;
  akm_snoop_done_t [BANKS-1:0] done;

  logic traffic_enable;

  akm_cfg_if cfg_if ();
  akm_line_req_if bank_req_if[BANKS] ();
  akm_host_bank_if bank_if[BANKS] ();
  akm_fault_if fault_if ();

  always_comb begin
    cfg_if.cfg = '0;
    cfg_if.cfg.traffic_enable = traffic_enable;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign req_valid[b] = bank_req_if[b].valid;
    assign req[b] = bank_req_if[b].req;
    assign bank_req_if[b].ready = req_ready[b];
    assign bank_if[b].grant_valid = grant_valid[b];
    assign bank_if[b].grant = grant[b];
    assign grant_ready[b] = bank_if[b].grant_ready;
    assign bank_if[b].snoop_valid = snoop_valid[b];
    assign bank_if[b].snoop = snoop[b];
    assign snoop_ready[b] = bank_if[b].snoop_ready;
    assign goack_valid[b] = bank_if[b].goack_valid;
    assign goack_line[b] = bank_if[b].goack_line;
    assign done_valid[b] = bank_if[b].snoop_done_valid;
    assign done[b] = bank_if[b].snoop_done;
  end

  akm_host_agent u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_if),
      .hl_rx_req_valid(hl_rx_req_valid),
      .hl_rx_req_opcode(hl_rx_req_opcode),
      .hl_rx_req_line(hl_rx_req_line),
      .hl_rx_req_tenant(hl_rx_req_tenant),
      .hl_rx_req_credit(hl_rx_req_credit),
      .hl_rx_rsp_valid(hl_rx_rsp_valid),
      .hl_rx_rsp_opcode(hl_rx_rsp_opcode),
      .hl_rx_rsp_dirty(hl_rx_rsp_dirty),
      .hl_rx_rsp_line(hl_rx_rsp_line),
      .hl_rx_dat_valid(hl_rx_dat_valid),
      .hl_rx_dat_kind(hl_rx_dat_kind),
      .hl_rx_dat_line(hl_rx_dat_line),
      .hl_rx_dat_be(hl_rx_dat_be),
      .hl_rx_dat_data(hl_rx_dat_data),
      .hl_rx_dat_credit(hl_rx_dat_credit),
      .hl_tx_rsp_valid(hl_tx_rsp_valid),
      .hl_tx_rsp_opcode(hl_tx_rsp_opcode),
      .hl_tx_rsp_line(hl_tx_rsp_line),
      .hl_tx_rsp_credit(hl_tx_rsp_credit),
      .hl_tx_dat_valid(hl_tx_dat_valid),
      .hl_tx_dat_line(hl_tx_dat_line),
      .hl_tx_dat_data(hl_tx_dat_data),
      .hl_tx_dat_credit(hl_tx_dat_credit),
      .hl_tx_snp_valid(hl_tx_snp_valid),
      .hl_tx_snp_opcode(hl_tx_snp_opcode),
      .hl_tx_snp_line(hl_tx_snp_line),
      .hl_tx_snp_credit(hl_tx_snp_credit),
      .bank_req(bank_req_if),
      .bank(bank_if),
      .fault(fault_if)
  );

  // Knobs, set per test
  int unsigned req_percent;
  int unsigned snoop_percent;
  int unsigned bank_ready_percent;
  int unsigned grant_delay_max;
  int unsigned answer_delay_max;
  int unsigned credit_return_percent;
  int unsigned host_buffer;
  int unsigned go_err_percent;
  bit generate_traffic;
  bit link_up;
  bit starve_rsp;
  bit starve_dat;
  bit starve_snp;
  bit stall_banks;
  bit faults_allowed;
  bit auto_answer;
  bit double_goack;

  // Scoreboard
  exp_req_t exp_req[line_t];
  exp_grant_t exp_grant[line_t];
  exp_done_t exp_done[line_t];
  logic exp_snoop[line_t];
  bit bank_wait_goack[line_t];
  bit host_busy[line_t];
  bit snoop_busy[line_t];
  exp_fault_t exp_faults[$];
  exp_fault_t seen_faults[$];

  // Host model
  int req_credits[PORTS];
  int wdat_credits[PORTS];
  int rsp_held[PORTS];
  int dat_held[PORTS];
  int snp_held[PORTS];
  int rsp_owed[PORTS];
  int dat_owed[PORTS];
  int snp_owed[PORTS];
  host_req_t raw_req_q[PORTS][$];
  host_dat_t wdat_q[PORTS][$];
  host_dat_t sdat_q[PORTS][$];
  host_rsp_t rsp_q[PORTS][$];
  line_t host_lines[PORTS][$];

  // Bank models
  bank_answer_t answer_q[BANKS][$];
  line_t bank_lines[BANKS][$];
  int unsigned snoops_open[BANKS];
  akm_d2h_snp_t forced_snoop_q[BANKS][$];

  // Statistics
  int unsigned stat_requests;
  int unsigned stat_writes;
  int unsigned stat_grants;
  int unsigned stat_gos;
  int unsigned stat_goacks;
  int unsigned stat_snoops;
  int unsigned stat_dones;
  int unsigned stat_dirty_dones;
  int unsigned stat_data_first;
  int unsigned stat_same_cycle_data;
  int unsigned stat_bank_stalls;
  int unsigned stat_full_rx;
  int unsigned stat_no_tx_credit[3];
  bit traffic_enable_past;

  // Helpers

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W / 32; i++) begin
      value[i*32+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic logic [STRB_W-1:0] random_be();
    logic [STRB_W-1:0] value;
    value[31:0]  = $urandom();
    value[63:32] = $urandom();
    return value;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int unsigned later(input int unsigned max_delay);
    return cycle + 1 + $urandom_range(max_delay);
  endfunction

  // Lines with varied high bits, sorted by port and by bank
  task automatic build_lines();
    line_t previous;
    previous = '0;
    for (int p = 0; p < PORTS; p++) host_lines[p].delete();
    for (int b = 0; b < BANKS; b++) bank_lines[b].delete();
    for (int i = 0; i < LINE_POOL; i++) begin
      line_t line;
      line = $urandom();
      if (i % 4 == 1) line = {~previous[31:16], previous[15:0]};
      if (line[31:24] == 8'hA5) line[31:24] = 8'h5A;
      previous = line;
      host_lines[host_port_of(line)].push_back(line);
      bank_lines[bank_of(line)].push_back(line);
    end
  endtask

  function automatic akm_op_e op_of(input logic [2:0] opcode);
    case (opcode)
      HREQ_RDSHARED: return OP_H_RDSHARED;
      HREQ_RDOWN: return OP_H_RDOWN;
      HREQ_WRLINE: return OP_H_WRLINE;
      HREQ_DIRTYEVICT: return OP_H_DIRTYEVICT;
      default: return OP_H_CLEANEVICT;
    endcase
  endfunction

  task automatic clear_models();
    exp_req.delete();
    exp_grant.delete();
    exp_done.delete();
    exp_snoop.delete();
    bank_wait_goack.delete();
    host_busy.delete();
    snoop_busy.delete();
    for (int p = 0; p < PORTS; p++) begin
      req_credits[p] = 0;
      wdat_credits[p] = 0;
      rsp_held[p] = 0;
      dat_held[p] = 0;
      snp_held[p] = 0;
      rsp_owed[p] = 0;
      dat_owed[p] = 0;
      snp_owed[p] = 0;
      raw_req_q[p].delete();
      wdat_q[p].delete();
      sdat_q[p].delete();
      rsp_q[p].delete();
    end
    for (int b = 0; b < BANKS; b++) begin
      answer_q[b].delete();
      forced_snoop_q[b].delete();
      snoops_open[b] = 0;
    end
  endtask

  // Host model, one port

  task automatic host_receive(input int p);
    line_t line;

    // Request and write-data credits
    if (hl_rx_req_credit[p]) begin
      if (!traffic_enable_past)
        fail($sformatf("port %0d: request credit before traffic_enable", p));
      req_credits[p]++;
      if (req_credits[p] > HOST_REQ_CREDITS) begin
        fail($sformatf("port %0d: host holds %0d request credits", p, req_credits[p]));
      end
    end
    if (hl_rx_dat_credit[p]) begin
      if (!traffic_enable_past) fail($sformatf("port %0d: data credit before traffic_enable", p));
      wdat_credits[p]++;
      if (wdat_credits[p] > HOST_WDATA_CREDITS) begin
        fail($sformatf("port %0d: host holds %0d data credits", p, wdat_credits[p]));
      end
    end

    // Grants
    if (hl_tx_dat_valid[p] && !hl_tx_rsp_valid[p]) begin
      fail($sformatf("port %0d: tx_dat without tx_rsp", p));
    end
    if (hl_tx_rsp_valid[p]) begin
      line = hl_tx_rsp_line[p];
      if (rsp_held[p] == 0) fail($sformatf("port %0d: tx_rsp without credit", p));
      rsp_held[p]--;
      rsp_owed[p]++;
      if (host_port_of(line) != p[0]) fail($sformatf("grant for line %h on port %0d", line, p));
      if (!exp_grant.exists(line)) begin
        fail($sformatf("port %0d: unexpected grant %0d for line %h", p, hl_tx_rsp_opcode[p], line));
      end else begin
        exp_grant_t expected;
        expected = exp_grant[line];
        exp_grant.delete(line);
        if (hl_tx_rsp_opcode[p] != expected.opcode) begin
          fail($sformatf(
               "line %h: grant %0d, expected %0d", line, hl_tx_rsp_opcode[p], expected.opcode));
        end
        if (expected.opcode == DRSP_GO_S || expected.opcode == DRSP_GO_E) begin
          if (!hl_tx_dat_valid[p]) begin
            fail($sformatf("line %h: GO without data in the same cycle", line));
          end else begin
            if (dat_held[p] == 0) fail($sformatf("port %0d: tx_dat without credit", p));
            dat_held[p]--;
            dat_owed[p]++;
            if (hl_tx_dat_line[p] != line)
              fail($sformatf("line %h: GO data for %h", line, hl_tx_dat_line[p]));
            if (hl_tx_dat_data[p] != expected.data)
              fail($sformatf("line %h: GO data differs", line));
          end
          begin
            int unsigned ack_cycle;
            ack_cycle = later(answer_delay_max);
            rsp_q[p].push_back('{opcode: HRSP_GOACK, dirty: 1'b0, line: line,
                               ready_cycle: ack_cycle});
            if (double_goack) begin
              rsp_q[p].push_back('{opcode: HRSP_GOACK, dirty: 1'b0, line: line,
                                 ready_cycle: ack_cycle});
            end
          end
        end else begin
          if (hl_tx_dat_valid[p]) fail($sformatf("line %h: data with a Cmp or GO_ERR", line));
          host_busy.delete(line);
        end
      end
    end

    // Snoops
    if (hl_tx_snp_valid[p]) begin
      logic shared;
      logic dirty;
      logic [DATA_W-1:0] data;
      int unsigned rsp_cycle;
      int unsigned dat_cycle;

      line = hl_tx_snp_line[p];
      if (snp_held[p] == 0) fail($sformatf("port %0d: tx_snp without credit", p));
      snp_held[p]--;
      snp_owed[p]++;
      if (host_port_of(line) != p[0]) fail($sformatf("snoop for line %h on port %0d", line, p));
      if (!exp_snoop.exists(line)) begin
        fail($sformatf("port %0d: unexpected snoop for line %h", p, line));
      end else begin
        if (exp_snoop[line] != hl_tx_snp_opcode[p]) fail($sformatf("line %h: snoop opcode", line));
        exp_snoop.delete(line);
      end
      if (auto_answer) begin
        shared = (hl_tx_snp_opcode[p] == DSNP_DATA) && chance(50);
        dirty = chance(50);
        data = random_data();
        exp_done[line] = '{shared: shared, dirty: dirty, data: dirty ? data : '0};
        rsp_cycle = later(answer_delay_max);
        rsp_q[p].push_back('{opcode: shared ? HRSP_RSPS : HRSP_RSPI, dirty: dirty, line: line,
                           ready_cycle: rsp_cycle});
        if (dirty) begin
          dat_cycle = later(answer_delay_max);
          if (dat_cycle < rsp_cycle) stat_data_first++;
          sdat_q[p].push_back('{kind: HDAT_SNOOP, line: line, be: '1, data: data,
                              use_credit: 1'b0, ready_cycle: dat_cycle});
        end
      end
    end
  endtask

  task automatic host_send(input int p);
    bit sent_write;

    hl_rx_req_valid[p]  <= 1'b0;
    hl_rx_rsp_valid[p]  <= 1'b0;
    hl_rx_dat_valid[p]  <= 1'b0;
    hl_tx_rsp_credit[p] <= 1'b0;
    hl_tx_dat_credit[p] <= 1'b0;
    hl_tx_snp_credit[p] <= 1'b0;
    sent_write = 1'b0;

    // Credits back to the block
    if (link_up) begin
      if (rsp_owed[p] > 0 && !starve_rsp && chance(credit_return_percent)) begin
        hl_tx_rsp_credit[p] <= 1'b1;
        rsp_owed[p]--;
        rsp_held[p]++;
      end
      if (dat_owed[p] > 0 && !starve_dat && chance(credit_return_percent)) begin
        hl_tx_dat_credit[p] <= 1'b1;
        dat_owed[p]--;
        dat_held[p]++;
      end
      if (snp_owed[p] > 0 && !starve_snp && chance(credit_return_percent)) begin
        hl_tx_snp_credit[p] <= 1'b1;
        snp_owed[p]--;
        snp_held[p]++;
      end
    end

    // Requests: scripted ones first, then random traffic
    if (raw_req_q[p].size() != 0) begin
      host_req_t item;
      item = raw_req_q[p][0];
      if (!item.use_credit || req_credits[p] > 0) begin
        void'(raw_req_q[p].pop_front());
        if (item.use_credit) req_credits[p]--;
        hl_rx_req_valid[p]  <= 1'b1;
        hl_rx_req_opcode[p] <= item.opcode;
        hl_rx_req_line[p]   <= item.line;
        hl_rx_req_tenant[p] <= item.tenant;
      end
    end else if (generate_traffic && req_credits[p] > 0 && chance(req_percent)) begin
      line_t line;
      bit found;
      found = 1'b0;
      for (int attempt = 0; attempt < 4 && !found; attempt++) begin
        line  = host_lines[p][$urandom_range(host_lines[p].size()-1)];
        found = !host_busy.exists(line);
      end
      if (found) begin
        logic [2:0] opcode;
        exp_req_t expected;
        opcode = 3'($urandom_range(4));
        expected.op = op_of(opcode);
        expected.tenant = 4'($urandom());
        expected.write = (opcode == HREQ_WRLINE) || (opcode == HREQ_DIRTYEVICT);
        expected.be = '0;
        expected.data = '0;
        if (expected.write) begin
          expected.be   = (opcode == HREQ_DIRTYEVICT) ? '1 : random_be();
          expected.data = random_data();
          wdat_q[p].push_back('{kind: HDAT_WRITE, line: line, be: expected.be,
                              data: expected.data, use_credit: 1'b1, ready_cycle: later(3) - 1});
          sent_write = 1'b1;
          stat_writes++;
        end
        exp_req[line]   = expected;
        host_busy[line] = 1'b1;
        req_credits[p]--;
        stat_requests++;
        hl_rx_req_valid[p]  <= 1'b1;
        hl_rx_req_opcode[p] <= opcode;
        hl_rx_req_line[p]   <= line;
        hl_rx_req_tenant[p] <= expected.tenant;
      end
    end
    if (req_credits[p] == 0 && traffic_enable) stat_full_rx++;
    if (rsp_held[p] == 0 && traffic_enable) stat_no_tx_credit[0]++;
    if (dat_held[p] == 0 && traffic_enable) stat_no_tx_credit[1]++;
    if (snp_held[p] == 0 && traffic_enable) stat_no_tx_credit[2]++;

    // Responses: the first one due
    for (int i = 0; i < rsp_q[p].size(); i++) begin
      if (rsp_q[p][i].ready_cycle <= cycle) begin
        host_rsp_t item;
        item = rsp_q[p][i];
        rsp_q[p].delete(i);
        hl_rx_rsp_valid[p]  <= 1'b1;
        hl_rx_rsp_opcode[p] <= item.opcode;
        hl_rx_rsp_dirty[p]  <= item.dirty;
        hl_rx_rsp_line[p]   <= item.line;
        if (item.opcode == HRSP_GOACK) host_busy.delete(item.line);
        break;
      end
    end

    // Data: write data in request order, or snoop data that is due
    begin
      bit write_due;
      int snoop_index;
      write_due = wdat_q[p].size() != 0 && wdat_q[p][0].ready_cycle <= cycle
          && (!wdat_q[p][0].use_credit || wdat_credits[p] > 0);
      snoop_index = -1;
      for (int i = 0; i < sdat_q[p].size(); i++) begin
        if (sdat_q[p][i].ready_cycle <= cycle) begin
          snoop_index = i;
          break;
        end
      end
      if (write_due && (snoop_index < 0 || chance(50))) begin
        host_dat_t item;
        item = wdat_q[p].pop_front();
        if (item.use_credit) wdat_credits[p]--;
        if (sent_write && hl_rx_req_line[p] == item.line) stat_same_cycle_data++;
        hl_rx_dat_valid[p] <= 1'b1;
        hl_rx_dat_kind[p] <= item.kind;
        hl_rx_dat_line[p] <= item.line;
        hl_rx_dat_be[p] <= item.be;
        hl_rx_dat_data[p] <= item.data;
      end else if (snoop_index >= 0) begin
        host_dat_t item;
        item = sdat_q[p][snoop_index];
        sdat_q[p].delete(snoop_index);
        hl_rx_dat_valid[p] <= 1'b1;
        hl_rx_dat_kind[p] <= item.kind;
        hl_rx_dat_line[p] <= item.line;
        hl_rx_dat_be[p] <= item.be;
        hl_rx_dat_data[p] <= item.data;
      end
    end
  endtask

  // Bank model, one bank

  task automatic bank_receive(input int b);
    line_t line;

    // Requests
    if (req_valid[b] && req_ready[b]) begin
      akm_line_req_t r;
      r = req[b];
      line = r.line;
      if (bank_of(line) != b[BANK_W-1:0]) fail($sformatf("bank %0d got line %h", b, line));
      if (r.src != SRC_HOST) fail($sformatf("line %h: source %0d", line, r.src));
      if (!exp_req.exists(line)) begin
        fail($sformatf("bank %0d: unexpected request op %0d for line %h", b, r.op, line));
      end else begin
        exp_req_t expected;
        bank_answer_t answer;
        expected = exp_req[line];
        exp_req.delete(line);
        if (r.op != expected.op)
          fail($sformatf("line %h: op %0d, expected %0d", line, r.op, expected.op));
        if (r.tenant != expected.tenant)
          fail($sformatf("line %h: tenant %0d, expected %0d", line, r.tenant, expected.tenant));
        if (expected.write && r.be != expected.be) fail($sformatf("line %h: byte enables", line));
        if (expected.write && r.data != expected.data) fail($sformatf("line %h: write data", line));
        answer.line = line;
        answer.data = random_data();
        answer.ready_cycle = later(grant_delay_max);
        case (r.op)
          OP_H_RDSHARED: answer.opcode = chance(go_err_percent) ? DRSP_GO_ERR : DRSP_GO_S;
          OP_H_RDOWN: answer.opcode = chance(go_err_percent) ? DRSP_GO_ERR : DRSP_GO_E;
          default: answer.opcode = DRSP_CMP;
        endcase
        answer_q[b].push_back(answer);
      end
    end
    if (req_valid[b] && !req_ready[b]) stat_bank_stalls++;
    if (grant_valid[b] && !grant_ready[b]) fail($sformatf("bank %0d: grant refused", b));

    // Grant handed over
    if (grant_valid[b] && grant_ready[b]) begin
      bank_answer_t answer;
      answer = answer_q[b].pop_front();
      exp_grant[answer.line] = '{opcode: answer.opcode, data: answer.data};
      if (answer.opcode == DRSP_GO_S || answer.opcode == DRSP_GO_E) begin
        bank_wait_goack[answer.line] = 1'b1;
        stat_gos++;
      end
      stat_grants++;
    end

    // Snoop handed over
    if (snoop_valid[b] && snoop_ready[b]) begin
      exp_snoop[snoop[b].line] = snoop[b].opcode;
      stat_snoops++;
    end

    // GoAck
    if (goack_valid[b]) begin
      line = goack_line[b];
      if (bank_of(line) != b[BANK_W-1:0]) fail($sformatf("GoAck for line %h at bank %0d", line, b));
      if (!bank_wait_goack.exists(line)) begin
        fail($sformatf("bank %0d: GoAck for line %h without a GO", b, line));
      end else begin
        bank_wait_goack.delete(line);
        stat_goacks++;
      end
    end

    // Snoop result
    if (done_valid[b]) begin
      akm_snoop_done_t d;
      d = done[b];
      line = d.line;
      if (bank_of(line) != b[BANK_W-1:0])
        fail($sformatf("snoop result for %h at bank %0d", line, b));
      if (!exp_done.exists(line)) begin
        fail($sformatf("bank %0d: unexpected snoop result for line %h", b, line));
      end else begin
        exp_done_t expected;
        expected = exp_done[line];
        exp_done.delete(line);
        if (d.state_shared != expected.shared) fail($sformatf("line %h: snoop state", line));
        if (d.dirty != expected.dirty)
          fail($sformatf("line %h: snoop dirty %0d, expected %0d", line, d.dirty, expected.dirty));
        if (expected.dirty && d.data != expected.data) fail($sformatf("line %h: snoop data", line));
        stat_dones++;
        if (d.dirty) stat_dirty_dones++;
      end
      snoop_busy.delete(line);
      snoops_open[b]--;
    end
  endtask

  task automatic bank_send(input int b);
    req_ready[b] <= !stall_banks && chance(bank_ready_percent);

    // Grant: offered once due, held until taken
    if (!(grant_valid[b] && !grant_ready[b])) begin
      grant_valid[b] <= 1'b0;
      if (answer_q[b].size() != 0 && answer_q[b][0].ready_cycle <= cycle) begin
        grant_valid[b] <= 1'b1;
        grant[b] <= '{
            opcode: answer_q[b][0].opcode,
            line: answer_q[b][0].line,
            data: answer_q[b][0].data
        };
      end
    end else if (grant_valid[b] && grant_ready[b]) begin
      grant_valid[b] <= 1'b0;
    end

    // Snoop: one line at a time
    if (snoop_valid[b] && !snoop_ready[b]) begin
      // held
    end else begin
      snoop_valid[b] <= 1'b0;
      if (forced_snoop_q[b].size() != 0) begin
        snoop_valid[b] <= 1'b1;
        snoop[b] <= forced_snoop_q[b].pop_front();
      end else if (generate_traffic && traffic_enable && chance(
              snoop_percent
          ) && snoops_open[b] < 24) begin
        line_t line;
        line = bank_lines[b][$urandom_range(bank_lines[b].size()-1)];
        if (!snoop_busy.exists(line)) begin
          snoop_busy[line] = 1'b1;
          snoops_open[b]++;
          snoop_valid[b] <= 1'b1;
          snoop[b] <= '{opcode: akm_dsnp_e'($urandom_range(1)), line: line};
        end
      end
    end
  endtask

  // Cycle loop. All models run in one process so their shared tables see
  // a fixed order.

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $display("ERROR watchdog: test not finished after %0d cycles", cycle_limit);
      $fatal(1);
    end

    if (!rst_n) begin
      check_quiet();
      hl_rx_req_valid <= '0;
      hl_rx_rsp_valid <= '0;
      hl_rx_dat_valid <= '0;
      hl_tx_rsp_credit <= '0;
      hl_tx_dat_credit <= '0;
      hl_tx_snp_credit <= '0;
      req_ready <= '0;
      grant_valid <= '0;
      snoop_valid <= '0;
    end else begin
      if (fault_if.valid) begin
        seen_faults.push_back('{tenant: fault_if.fault.tenant, line: fault_if.fault.line});
        if (fault_if.fault.kind != FLT_HOST_UNEXPECTED || fault_if.fault.source != FSRC_HOST) begin
          fail("fault report with wrong kind or source");
        end
        if (!faults_allowed) fail($sformatf("unexpected fault for line %h", fault_if.fault.line));
      end
      for (int b = 0; b < BANKS; b++) bank_receive(b);
      for (int p = 0; p < PORTS; p++) host_receive(p);
      for (int b = 0; b < BANKS; b++) bank_send(b);
      for (int p = 0; p < PORTS; p++) host_send(p);
    end
    traffic_enable_past = traffic_enable;
  end

  // The link must be quiet at every edge in reset, and the bank side from one
  // cycle into reset, when its registered outputs have cleared
  bit reset_past;
  int unsigned quiet_checks;
  always @(posedge clk) reset_past <= !rst_n;

  task automatic check_quiet();
    quiet_checks++;
    if (hl_rx_req_credit != '0 || hl_rx_dat_credit != '0) fail("credit given in reset");
    if (hl_tx_rsp_valid != '0 || hl_tx_dat_valid != '0 || hl_tx_snp_valid != '0) begin
      fail("message sent in reset");
    end
    if (!reset_past) return;
    if (req_valid != '0) fail("bank request in reset");
    if (grant_ready != '0 || snoop_ready != '0) fail("bank channel ready in reset");
    if (goack_valid != '0 || done_valid != '0) fail("GoAck or snoop result in reset");
    if (fault_if.valid) fail("fault in reset");
  endtask

  // Sequences

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Link up, with every host buffer free
  function automatic void raise_link();
    link_up = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      rsp_owed[p] = host_buffer;
      dat_owed[p] = host_buffer;
      snp_owed[p] = host_buffer;
    end
  endfunction

  // Reset, link up with host credits, then traffic_enable
  task automatic start_up(input int unsigned reset_cycles);
    rst_n <= 1'b0;
    traffic_enable <= 1'b0;
    link_up = 1'b0;
    wait_cycles(reset_cycles);
    clear_models();
    rst_n <= 1'b1;
    wait_cycles(3);
    raise_link();
    wait_cycles(4 + $urandom_range(20));
    traffic_enable <= 1'b1;
  endtask

  function automatic bit idle();
    bit empty;
    empty = exp_req.size() == 0 && exp_grant.size() == 0 && exp_done.size() == 0
        && exp_snoop.size() == 0 && bank_wait_goack.size() == 0 && host_busy.size() == 0
        && snoop_busy.size() == 0;
    for (int p = 0; p < PORTS; p++) begin
      empty &= raw_req_q[p].size() == 0 && wdat_q[p].size() == 0 && sdat_q[p].size() == 0
          && rsp_q[p].size() == 0;
      empty &= req_credits[p] == HOST_REQ_CREDITS && wdat_credits[p] == HOST_WDATA_CREDITS;
    end
    for (int b = 0; b < BANKS; b++) empty &= answer_q[b].size() == 0 && !snoop_valid[b];
    return empty;
  endfunction

  task automatic drain(input int unsigned limit);
    int unsigned waited;
    generate_traffic = 1'b0;
    starve_rsp = 1'b0;
    starve_dat = 1'b0;
    starve_snp = 1'b0;
    stall_banks = 1'b0;
    waited = 0;
    while (!idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(20);
    if (!idle()) begin
      fail($sformatf(
           "not idle after drain: %0d requests, %0d grants, %0d snoops, %0d results, %0d GoAcks, %0d busy lines",
           exp_req.size(),
           exp_grant.size(),
           exp_snoop.size(),
           exp_done.size(),
           bank_wait_goack.size(),
           host_busy.size()
           ));
      for (int p = 0; p < PORTS; p++) begin
        fail($sformatf(
             "port %0d: host holds %0d request and %0d data credits",
             p,
             req_credits[p],
             wdat_credits[p]
             ));
      end
    end
  endtask

  // Random traffic with credit starvation windows on every channel
  task automatic run_random(input int unsigned cycles, input bit starve);
    int unsigned elapsed;
    generate_traffic = 1'b1;
    elapsed = 0;
    while (elapsed < cycles) begin
      if (starve && chance(2)) begin
        case ($urandom_range(
            3
        ))
          0: starve_rsp = !starve_rsp;
          1: starve_dat = !starve_dat;
          2: starve_snp = !starve_snp;
          default: stall_banks = !stall_banks;
        endcase
      end
      @(posedge clk);
      elapsed++;
    end
  endtask

  task automatic expect_fault(input line_t line, input logic [TENANT_W-1:0] tenant);
    exp_faults.push_back('{tenant: tenant, line: line});
  endtask

  task automatic check_faults();
    exp_fault_t remaining[$];
    remaining = seen_faults;
    foreach (exp_faults[i]) begin
      int found;
      found = -1;
      foreach (remaining[j]) begin
        if (remaining[j] == exp_faults[i]) begin
          found = j;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "missing fault for line %h tenant %0d", exp_faults[i].line, exp_faults[i].tenant));
      end else begin
        remaining.delete(found);
      end
    end
    foreach (remaining[j]) fail($sformatf("extra fault for line %h", remaining[j].line));
    $display("faults: %0d expected, %0d reported", exp_faults.size(), seen_faults.size());
  endtask

  // A line of the given port that no random traffic uses
  function automatic line_t spare_line(input int p, input int b, input int unsigned salt);
    line_t line;
    for (int unsigned i = 0; i < 4096; i++) begin
      line = {8'hA5, 12'(salt), 12'(i)};
      if (host_port_of(line) == p[0] && bank_of(line) == b[BANK_W-1:0]) return line;
    end
    return '0;
  endfunction

  task automatic send_raw_rsp(input int p, input logic [1:0] opcode, input logic dirty,
                              input line_t line);
    rsp_q[p].push_back('{opcode: opcode, dirty: dirty, line: line, ready_cycle: cycle});
  endtask

  task automatic send_raw_dat(input int p, input logic kind, input line_t line,
                              input logic use_credit);
    host_dat_t item;
    item = '{
        kind: kind,
        line: line,
        be: '1,
        data: random_data(),
        use_credit: use_credit,
        ready_cycle: cycle
    };
    if (kind == HDAT_WRITE) wdat_q[p].push_back(item);
    else sdat_q[p].push_back(item);
  endtask

  // Snoop from a bank, answered by the test itself
  task automatic bank_snoop(input akm_dsnp_e opcode, input line_t line);
    int b;
    b = int'(bank_of(line));
    snoop_busy[line] = 1'b1;
    snoops_open[b]++;
    forced_snoop_q[b].push_back('{opcode: opcode, line: line});
    wait_cycles(3);
    while (forced_snoop_q[b].size() != 0 || snoop_valid[b] || exp_snoop.exists(
        line
    )) begin
      @(posedge clk);
    end
  endtask

  // Every message the block does not expect, one after the other
  task automatic test_unexpected();
    line_t line;
    faults_allowed = 1'b1;

    // Before traffic_enable no credit exists
    rst_n <= 1'b0;
    traffic_enable <= 1'b0;
    link_up = 1'b0;
    wait_cycles(5);
    clear_models();
    rst_n <= 1'b1;
    wait_cycles(3);
    line = spare_line(0, 1, 1);
    raw_req_q[0].push_back('{opcode: HREQ_RDSHARED, line: line, tenant: 4'd7, use_credit: 1'b0
                           });
    expect_fault(line, 4'd7);
    line = spare_line(1, 2, 2);
    send_raw_dat(1, HDAT_WRITE, line, 1'b0);
    expect_fault(line, 4'd0);
    wait_cycles(10);
    raise_link();
    traffic_enable <= 1'b1;
    wait_cycles(40);

    // Write data with no write waiting
    line = spare_line(0, 0, 3);
    send_raw_dat(0, HDAT_WRITE, line, 1'b1);
    expect_fault(line, 4'd0);
    wait_cycles(5);

    // Unknown request opcode, with a credit
    line = spare_line(1, 3, 4);
    raw_req_q[1].push_back('{opcode: 3'd6, line: line, tenant: 4'd9, use_credit: 1'b1});
    expect_fault(line, 4'd9);
    wait_cycles(5);

    // Unknown response opcode
    line = spare_line(0, 2, 5);
    send_raw_rsp(0, 2'd3, 1'b0, line);
    expect_fault(line, 4'd0);
    wait_cycles(5);

    // GoAck, RspI and snoop data with nothing outstanding, on both ports in one cycle
    for (int p = 0; p < PORTS; p++) begin
      line = spare_line(p, p, 6);
      send_raw_rsp(p, HRSP_GOACK, 1'b0, line);
      expect_fault(line, 4'd0);
    end
    wait_cycles(5);
    for (int p = 0; p < PORTS; p++) begin
      line = spare_line(p, 3 - p, 7);
      send_raw_rsp(p, HRSP_RSPI, 1'b1, line);
      expect_fault(line, 4'd0);
      line = spare_line(p, 1, 8);
      send_raw_dat(p, HDAT_SNOOP, line, 1'b0);
      expect_fault(line, 4'd0);
    end
    wait_cycles(8);

    // RspS to BISnpInv: reported, and the result still reaches the bank
    line = spare_line(1, 0, 9);
    auto_answer = 1'b0;
    bank_snoop(DSNP_INV, line);
    exp_done[line] = '{shared: 1'b1, dirty: 1'b0, data: '0};
    send_raw_rsp(1, HRSP_RSPS, 1'b0, line);
    expect_fault(line, 4'd0);
    wait_cycles(10);

    // Snoop data, then a clean response: the data is dropped and reported
    line = spare_line(0, 3, 10);
    bank_snoop(DSNP_DATA, line);
    exp_done[line] = '{shared: 1'b1, dirty: 1'b0, data: '0};
    send_raw_dat(0, HDAT_SNOOP, line, 1'b0);
    wait_cycles(3);
    send_raw_rsp(0, HRSP_RSPS, 1'b0, line);
    expect_fault(line, 4'd0);
    wait_cycles(10);

    // Same, with data and response in one cycle
    line = spare_line(1, 1, 11);
    bank_snoop(DSNP_DATA, line);
    exp_done[line] = '{shared: 1'b0, dirty: 1'b0, data: '0};
    send_raw_dat(1, HDAT_SNOOP, line, 1'b0);
    send_raw_rsp(1, HRSP_RSPI, 1'b0, line);
    expect_fault(line, 4'd0);
    wait_cycles(10);

    // A second dirty response to one snoop, then its data
    line = spare_line(0, 1, 12);
    bank_snoop(DSNP_DATA, line);
    begin
      logic [DATA_W-1:0] data;
      data = random_data();
      exp_done[line] = '{shared: 1'b1, dirty: 1'b1, data: data};
      send_raw_rsp(0, HRSP_RSPS, 1'b1, line);
      wait_cycles(2);
      send_raw_rsp(0, HRSP_RSPS, 1'b1, line);
      expect_fault(line, 4'd0);
      wait_cycles(4);
      sdat_q[0].push_back('{kind: HDAT_SNOOP, line: line, be: '1, data: data, use_credit: 1'b0,
                          ready_cycle: cycle});
    end
    wait_cycles(10);

    // A response on the wrong port
    line = spare_line(0, 2, 13);
    bank_snoop(DSNP_INV, line);
    send_raw_rsp(1, HRSP_RSPI, 1'b0, line);
    expect_fault(line, 4'd0);
    wait_cycles(4);
    exp_done[line] = '{shared: 1'b0, dirty: 1'b0, data: '0};
    send_raw_rsp(0, HRSP_RSPI, 1'b0, line);
    wait_cycles(10);

    // WrLine, then a beat for another line, then its own beat
    line = spare_line(1, 2, 14);
    begin
      line_t other;
      exp_req_t expected;
      other = spare_line(1, 2, 15);
      expected = '{
          op: OP_H_WRLINE,
          tenant: 4'd3,
          write: 1'b1,
          be: random_be(),
          data: random_data()
      };
      exp_req[line] = expected;
      host_busy[line] = 1'b1;
      raw_req_q[1].push_back('{opcode: HREQ_WRLINE, line: line, tenant: 4'd3, use_credit: 1'b1
                             });
      send_raw_dat(1, HDAT_WRITE, other, 1'b1);
      expect_fault(other, 4'd0);
      wdat_q[1].push_back('{kind: HDAT_WRITE, line: line, be: expected.be, data: expected.data,
                          use_credit: 1'b1, ready_cycle: cycle + 6});
    end
    wait_cycles(40);

    // One GO answered by two GoAcks in a row: the second is reported
    go_err_percent = 0;
    double_goack   = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      line = spare_line(p, 2 * p, 60);
      exp_req[line] = '{op: OP_H_RDOWN, tenant: 4'd4, write: 1'b0, be: '0, data: '0};
      host_busy[line] = 1'b1;
      raw_req_q[p].push_back('{opcode: HREQ_RDOWN, line: line, tenant: 4'd4, use_credit: 1'b1});
      expect_fault(line, 4'd0);
    end
    wait_cycles(80);
    double_goack = 1'b0;

    // Requests past the credits: the banks stop taking requests until the
    // host has used every credit, then one more is sent without one
    stall_banks  = 1'b1;
    wait_cycles(3);
    begin
      int unsigned quiet;
      int unsigned used;
      quiet = 0;
      used  = 0;
      while (quiet < 40 && used < 64) begin
        if (req_credits[0] > 0 && raw_req_q[0].size() == 0) begin
          line = spare_line(0, int'(used % 4), 100 + used);
          exp_req[line] = '{op: OP_H_CLEANEVICT, tenant: 4'd1, write: 1'b0, be: '0, data: '0};
          host_busy[line] = 1'b1;
          raw_req_q[0].push_back('{opcode: HREQ_CLEANEVICT, line: line, tenant: 4'd1,
                                 use_credit: 1'b1});
          used++;
          quiet = 0;
        end else begin
          quiet++;
        end
        @(posedge clk);
      end
      $display("unexpected: %0d requests sent before the credits ran out", used);
    end
    if (req_credits[0] != 0) fail($sformatf("host still holds %0d credits", req_credits[0]));
    line = spare_line(0, 0, 99);
    raw_req_q[0].push_back('{opcode: HREQ_RDOWN, line: line, tenant: 4'd12, use_credit: 1'b0});
    expect_fault(line, 4'd12);
    wait_cycles(20);
    if (req_credits[0] != 0) fail("credit returned while the banks were stalled");
    stall_banks = 1'b0;

    // More credits than the counters hold, on tx_snp of one port and tx_rsp
    // of the other
    wait_cycles(20);
    snp_owed[1] = int'(TX_CREDIT_MAX) + 1 - snp_held[1];
    rsp_owed[0] = int'(TX_CREDIT_MAX) + 1 - rsp_held[0];
    credit_return_percent = 100;
    wait_cycles(80);
    expect_fault('0, 4'd0);
    expect_fault('0, 4'd0);

    auto_answer = 1'b1;
    drain(2000);
    check_faults();
  endtask

  // An access in the first cycle traffic_enable is high, from both sides
  task automatic test_first_cycle();
    line_t line;
    int b;
    rst_n <= 1'b0;
    traffic_enable <= 1'b0;
    link_up = 1'b0;
    wait_cycles(5);
    clear_models();
    rst_n <= 1'b1;
    wait_cycles(2);
    raise_link();
    credit_return_percent = 100;
    wait_cycles(host_buffer + 4);

    // Snoop offered in the cycle traffic_enable rises, and requests queued
    // ahead so that they go with the first credits
    @(negedge clk);
    line = spare_line(1, 2, 50);
    b = int'(bank_of(line));
    snoop_busy[line] = 1'b1;
    snoops_open[b]++;
    traffic_enable = 1'b1;
    snoop_valid[b] = 1'b1;
    snoop[b] = '{opcode: DSNP_DATA, line: line};
    for (int p = 0; p < PORTS; p++) begin
      line = spare_line(p, p + 1, 51);
      exp_req[line] = '{op: OP_H_RDSHARED, tenant: 4'(p + 2), write: 1'b0, be: '0, data: '0};
      host_busy[line] = 1'b1;
      raw_req_q[p].push_back('{opcode: HREQ_RDSHARED, line: line, tenant: 4'(p + 2),
                             use_credit: 1'b1});
    end
    @(posedge clk);
    if (!snoop_ready[b]) fail("snoop not taken in the first cycle of traffic_enable");
    begin
      int unsigned start;
      start = cycle;
      while (raw_req_q[0].size() != 0 || raw_req_q[1].size() != 0) @(posedge clk);
      $display("first_cycle: requests sent %0d cycles after traffic_enable", cycle - start);
      if (cycle - start > 4) fail($sformatf("first request only after %0d cycles", cycle - start));
    end
    run_random(3000, 1'b0);
    drain(3000);
  endtask

  // Reset in the middle of traffic, several times
  task automatic test_reset();
    start_up(5);
    for (int round = 0; round < 4; round++) begin
      run_random(800 + $urandom_range(400), 1'b1);
      rst_n <= 1'b0;
      traffic_enable <= 1'b0;
      link_up = 1'b0;
      generate_traffic = 1'b0;
      starve_rsp = 1'b0;
      starve_dat = 1'b0;
      starve_snp = 1'b0;
      stall_banks = 1'b0;
      wait_cycles(2 + $urandom_range(6));
      clear_models();
      rst_n <= 1'b1;
      wait_cycles(3);
      if (hl_rx_req_credit != '0 || hl_rx_dat_credit != '0) fail("credit before traffic_enable");
      raise_link();
      wait_cycles(3 + $urandom_range(10));
      traffic_enable <= 1'b1;
    end
    run_random(1500, 1'b0);
    drain(3000);
  endtask

  // Whether the output a round of reset_link waits for is high: a GO, a Cmp,
  // a snoop, a request credit or a write-data credit of one port
  function automatic bit link_target(input int unsigned kind, input int p);
    case (kind)
      0: return hl_tx_rsp_valid[p] && hl_tx_dat_valid[p];
      1: return hl_tx_rsp_valid[p] && (hl_tx_rsp_opcode[p] == DRSP_CMP);
      2: return hl_tx_snp_valid[p];
      3: return hl_rx_req_credit[p];
      default: return hl_rx_dat_credit[p];
    endcase
  endfunction

  // Resets that fall between two edges in a cycle in which the agent drives
  // a message or a credit, as a reset from another clock phase would. Every
  // link valid and credit must drop with rst_n.
  task automatic test_reset_link();
    string names[5] = '{"GO", "Cmp", "snoop", "request credit", "write-data credit"};
    int unsigned caught;
    start_up(5);
    caught = 0;
    for (int round = 0; round < 20; round++) begin
      int unsigned kind;
      int p;
      int unsigned waited;
      bit seen;
      string what;
      kind = round % 5;
      p = (round / 5) % 2;
      run_random(50 + $urandom_range(400), 1'b0);

      // Wait between edges for the chosen output
      what   = $sformatf("round %0d, %s on port %0d", round, names[kind], p);
      waited = 0;
      @(negedge clk);
      seen = link_target(kind, p);
      while (!seen && waited < 5000) begin
        @(negedge clk);
        seen = link_target(kind, p);
        waited++;
      end
      if (!seen) begin
        fail({what, ": not seen in 5000 cycles"});
        continue;
      end
      caught++;

      rst_n = 1'b0;
      #1;
      if (hl_rx_req_credit != '0 || hl_rx_dat_credit != '0) begin
        fail({what, ": credit still given after rst_n fell"});
      end
      if (hl_tx_rsp_valid != '0 || hl_tx_dat_valid != '0 || hl_tx_snp_valid != '0) begin
        fail({what, ": message still sent after rst_n fell"});
      end

      // Control clears traffic_enable at the first edge in reset
      @(posedge clk);
      traffic_enable <= 1'b0;
      link_up = 1'b0;
      generate_traffic = 1'b0;
      wait_cycles(1 + $urandom_range(4));
      clear_models();
      rst_n <= 1'b1;
      wait_cycles(3);
      raise_link();
      wait_cycles(3 + $urandom_range(10));
      traffic_enable <= 1'b1;
    end
    $display("reset_link: %0d resets on a message or credit, %0d edges checked in reset", caught,
             quiet_checks);
    if (caught != 20) fail($sformatf("only %0d of 20 resets fell on their target", caught));
    run_random(1500, 1'b0);
    drain(3000);
  endtask

  initial begin
    rst_n = 1'b0;
    traffic_enable = 1'b0;
    cycle = 0;
    errors = 0;
    link_up = 1'b0;
    generate_traffic = 1'b0;
    starve_rsp = 1'b0;
    starve_dat = 1'b0;
    starve_snp = 1'b0;
    stall_banks = 1'b0;
    faults_allowed = 1'b0;
    auto_answer = 1'b1;
    double_goack = 1'b0;
    traffic_enable_past = 1'b0;
    hl_rx_req_valid = '0;
    hl_rx_rsp_valid = '0;
    hl_rx_dat_valid = '0;
    hl_tx_rsp_credit = '0;
    hl_tx_dat_credit = '0;
    hl_tx_snp_credit = '0;
    req_ready = '0;
    grant_valid = '0;
    snoop_valid = '0;
    hl_rx_req_opcode = '0;
    hl_rx_req_line = '0;
    hl_rx_req_tenant = '0;
    hl_rx_rsp_opcode = '0;
    hl_rx_rsp_dirty = '0;
    hl_rx_rsp_line = '0;
    hl_rx_dat_kind = '0;
    hl_rx_dat_line = '0;
    hl_rx_dat_be = '0;
    hl_rx_dat_data = '0;
    grant = '0;
    snoop = '0;

    req_percent = 60;
    snoop_percent = 8;
    bank_ready_percent = 80;
    grant_delay_max = 20;
    answer_delay_max = 8;
    credit_return_percent = 70;
    host_buffer = 8;
    go_err_percent = 10;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("CYCLE_LIMIT=%d", cycle_limit)) cycle_limit = 60000;
    build_lines();

    case (test_name)
      "smoke": begin
        req_percent = 20;
        start_up(5);
        run_random(1500, 1'b0);
        drain(2000);
      end
      "random": begin
        start_up(5);
        run_random(8000, 1'b0);
        drain(3000);
      end
      "starve": begin
        bank_ready_percent = 60;
        grant_delay_max = 60;
        snoop_percent = 15;
        start_up(5);
        run_random(12000, 1'b1);
        drain(4000);
      end
      "tight": begin
        // Few host credits and fast answers keep every buffer near full
        host_buffer = 2;
        req_percent = 100;
        snoop_percent = 30;
        bank_ready_percent = 95;
        grant_delay_max = 4;
        answer_delay_max = 2;
        credit_return_percent = 40;
        start_up(5);
        run_random(6000, 1'b0);
        drain(3000);
      end
      "unexpected": test_unexpected();
      "first_cycle": test_first_cycle();
      "reset": test_reset();
      "reset_link": test_reset_link();
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase

    $display(
        "%s: %0d requests (%0d writes, %0d with data in the same cycle), %0d grants, %0d GOs, %0d GoAcks",
        test_name, stat_requests, stat_writes, stat_same_cycle_data, stat_grants, stat_gos,
        stat_goacks);
    $display("%s: cycles with no tx credit at the block (both ports): rsp %0d, dat %0d, snp %0d",
             test_name, stat_no_tx_credit[0], stat_no_tx_credit[1], stat_no_tx_credit[2]);
    $display(
        "%s: %0d snoops, %0d results (%0d dirty, %0d with data first), %0d bank stall cycles, %0d cycles without request credit",
        test_name, stat_snoops, stat_dones, stat_dirty_dones, stat_data_first, stat_bank_stalls,
        stat_full_rx);

    if (test_name == "starve" || test_name == "tight") begin
      if (stat_full_rx == 0) fail("request credits never ran out");
      for (int i = 0; i < 3; i++) begin
        if (stat_no_tx_credit[i] < 100) fail($sformatf("tx channel %0d never starved", i));
      end
    end
    if (test_name != "unexpected") begin
      if (stat_requests < 50) fail("too few requests");
      if (stat_snoops < 20) fail("too few snoops");
      if (stat_dirty_dones == 0) fail("no dirty snoop result");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR %0d errors", errors);
    end
    $finish;
  end

endmodule
