// Host link agent: the two host ports, their credits and the traffic to and from the banks.
// Each port registers its rx channels, buffers requests per bank and sends
// grants and snoops under the host's credits. Every request reserves the
// answer space it needs when it is accepted, so grants are always taken, and
// every snoop reserves room for its response and data when it is sent.
module akm_host_agent
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    akm_cfg_if.unit cfg,

    input  logic [NUM_HOST_PORTS-1:0]                  hl_rx_req_valid,
    input  logic [NUM_HOST_PORTS-1:0][            2:0] hl_rx_req_opcode,
    input  logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_rx_req_line,
    input  logic [NUM_HOST_PORTS-1:0][   TENANT_W-1:0] hl_rx_req_tenant,
    output logic [NUM_HOST_PORTS-1:0]                  hl_rx_req_credit,
    input  logic [NUM_HOST_PORTS-1:0]                  hl_rx_rsp_valid,
    input  logic [NUM_HOST_PORTS-1:0][            1:0] hl_rx_rsp_opcode,
    input  logic [NUM_HOST_PORTS-1:0]                  hl_rx_rsp_dirty,
    input  logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_rx_rsp_line,
    input  logic [NUM_HOST_PORTS-1:0]                  hl_rx_dat_valid,
    input  logic [NUM_HOST_PORTS-1:0]                  hl_rx_dat_kind,
    input  logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_rx_dat_line,
    input  logic [NUM_HOST_PORTS-1:0][     STRB_W-1:0] hl_rx_dat_be,
    input  logic [NUM_HOST_PORTS-1:0][     DATA_W-1:0] hl_rx_dat_data,
    output logic [NUM_HOST_PORTS-1:0]                  hl_rx_dat_credit,

    output logic [NUM_HOST_PORTS-1:0]                  hl_tx_rsp_valid,
    output logic [NUM_HOST_PORTS-1:0][            1:0] hl_tx_rsp_opcode,
    output logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_rsp_line,
    input  logic [NUM_HOST_PORTS-1:0]                  hl_tx_rsp_credit,
    output logic [NUM_HOST_PORTS-1:0]                  hl_tx_dat_valid,
    output logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_dat_line,
    output logic [NUM_HOST_PORTS-1:0][     DATA_W-1:0] hl_tx_dat_data,
    input  logic [NUM_HOST_PORTS-1:0]                  hl_tx_dat_credit,
    output logic [NUM_HOST_PORTS-1:0]                  hl_tx_snp_valid,
    output logic [NUM_HOST_PORTS-1:0]                  hl_tx_snp_opcode,
    output logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] hl_tx_snp_line,
    input  logic [NUM_HOST_PORTS-1:0]                  hl_tx_snp_credit,

    akm_line_req_if.src bank_req[NUM_BANKS],
    akm_host_bank_if.agent bank[NUM_BANKS],
    akm_fault_if.src fault
);

  // Answer space per port: requests accepted and not yet answered on tx_rsp
  localparam int unsigned GRANT_SLOTS = 32;
  localparam int unsigned SNOOP_FIFO_DEPTH = 2;
  localparam int unsigned FAULTS_PER_PORT = 4;
  localparam int unsigned FAULT_INPUTS = NUM_HOST_PORTS * FAULTS_PER_PORT;
  localparam int unsigned FAULT_QUEUE_DEPTH = 4;

  logic running;
  logic traffic_enable;

  // Registered link inputs
  logic [NUM_HOST_PORTS-1:0] req_valid;
  logic [NUM_HOST_PORTS-1:0][2:0] req_opcode;
  logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] req_line;
  logic [NUM_HOST_PORTS-1:0][TENANT_W-1:0] req_tenant;
  logic [NUM_HOST_PORTS-1:0] rsp_valid;
  logic [NUM_HOST_PORTS-1:0][1:0] rsp_opcode;
  logic [NUM_HOST_PORTS-1:0] rsp_dirty;
  logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] rsp_line;
  logic [NUM_HOST_PORTS-1:0] dat_arrived;
  akm_h2d_dat_t [NUM_HOST_PORTS-1:0] dat_arrived_beat;
  logic [NUM_HOST_PORTS-1:0] dat_valid;
  akm_h2d_dat_t [NUM_HOST_PORTS-1:0] dat_beat;
  logic [NUM_HOST_PORTS-1:0] tx_rsp_credit;
  logic [NUM_HOST_PORTS-1:0] tx_dat_credit;
  logic [NUM_HOST_PORTS-1:0] tx_snp_credit;

  // Flattened bank channels
  logic [NUM_BANKS-1:0] bank_req_valid;
  logic [NUM_BANKS-1:0] bank_req_ready;
  akm_line_req_t [NUM_BANKS-1:0] bank_req_payload;
  logic [NUM_BANKS-1:0] grant_valid;
  logic [NUM_BANKS-1:0] grant_ready;
  akm_host_grant_t [NUM_BANKS-1:0] grant;
  logic [NUM_BANKS-1:0] snoop_in_valid;
  logic [NUM_BANKS-1:0] snoop_in_ready;
  akm_d2h_snp_t [NUM_BANKS-1:0] snoop_in;
  logic [NUM_BANKS-1:0] goack_valid;
  logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] goack_line;
  logic [NUM_BANKS-1:0] snoop_done_valid;
  akm_snoop_done_t [NUM_BANKS-1:0] snoop_done;

  // Per port and bank
  logic [NUM_HOST_PORTS-1:0][NUM_BANKS-1:0] out_valid;
  akm_line_req_t [NUM_HOST_PORTS-1:0][NUM_BANKS-1:0] out_req;
  logic [NUM_HOST_PORTS-1:0][NUM_BANKS-1:0] out_pop;
  logic [NUM_HOST_PORTS-1:0][NUM_BANKS-1:0] queued_grant_valid;
  akm_host_grant_t [NUM_HOST_PORTS-1:0][NUM_BANKS-1:0] queued_grant;
  logic [NUM_HOST_PORTS-1:0][NUM_BANKS-1:0] queued_grant_pop;
  logic [NUM_BANKS-1:0] snoop_head_valid;
  logic [NUM_BANKS-1:0][$clog2(SNOOP_FIFO_DEPTH+1)-1:0] snoop_count;
  akm_d2h_snp_t [NUM_BANKS-1:0] snoop_head;
  logic [NUM_BANKS-1:0][HOST_PORT_W-1:0] snoop_head_port;
  logic [NUM_HOST_PORTS-1:0][NUM_BANKS-1:0] snoop_offer;
  logic [NUM_HOST_PORTS-1:0][NUM_BANKS-1:0] snoop_pop;

  // Per port
  logic [NUM_HOST_PORTS-1:0] req_credit;
  logic [NUM_HOST_PORTS-1:0] wdat_credit;
  logic [NUM_HOST_PORTS-1:0] tx_rsp_valid;
  logic [NUM_HOST_PORTS-1:0] tx_dat_valid;
  logic [NUM_HOST_PORTS-1:0] tx_snp_valid;
  logic [NUM_HOST_PORTS-1:0] answer_sent;
  logic [NUM_HOST_PORTS-1:0] ack_valid;
  logic [NUM_HOST_PORTS-1:0][LINE_ADDR_W-1:0] ack_line;
  logic [NUM_HOST_PORTS-1:0][BANK_W-1:0] ack_bank;
  logic [NUM_HOST_PORTS-1:0] ack_taken;
  logic [NUM_HOST_PORTS-1:0] done_valid;
  akm_snoop_done_t [NUM_HOST_PORTS-1:0] done;
  logic [NUM_HOST_PORTS-1:0][BANK_W-1:0] done_bank;
  logic [NUM_HOST_PORTS-1:0] done_taken;
  logic [NUM_HOST_PORTS-1:0] req_fault;
  logic [NUM_HOST_PORTS-1:0] wdat_fault;
  logic [NUM_HOST_PORTS-1:0] sdat_fault;
  logic [NUM_HOST_PORTS-1:0] goack_fault;
  logic [NUM_HOST_PORTS-1:0] snoop_rsp_fault;
  logic [NUM_HOST_PORTS-1:0] rsp_opcode_fault;
  logic [NUM_HOST_PORTS-1:0] grant_credit_fault;
  logic [NUM_HOST_PORTS-1:0] snoop_credit_fault;

  // Faults
  logic [FAULT_INPUTS-1:0] report_valid;
  akm_fault_t [FAULT_INPUTS-1:0] report;
  logic fault_valid;
  akm_fault_t fault_report;

  // Rank between the ports for GoAcks and snoop results to one bank
  logic ack_priority;
  logic done_priority;

  assign traffic_enable = cfg.cfg.traffic_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Link input registers. A data beat takes a second stage so that it is
  // looked at after a request sent in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= '0;
      rsp_valid <= '0;
      dat_arrived <= '0;
      dat_valid <= '0;
      tx_rsp_credit <= '0;
      tx_dat_credit <= '0;
      tx_snp_credit <= '0;
    end else begin
      req_valid <= hl_rx_req_valid;
      rsp_valid <= hl_rx_rsp_valid;
      dat_arrived <= hl_rx_dat_valid;
      dat_valid <= dat_arrived;
      tx_rsp_credit <= hl_tx_rsp_credit;
      tx_dat_credit <= hl_tx_dat_credit;
      tx_snp_credit <= hl_tx_snp_credit;
    end
  end

  always_ff @(posedge clk) begin
    req_opcode <= hl_rx_req_opcode;
    req_line   <= hl_rx_req_line;
    req_tenant <= hl_rx_req_tenant;
    rsp_opcode <= hl_rx_rsp_opcode;
    rsp_dirty  <= hl_rx_rsp_dirty;
    rsp_line   <= hl_rx_rsp_line;
    for (int p = 0; p < NUM_HOST_PORTS; p++) begin
      dat_arrived_beat[p].kind <= akm_hdat_e'(hl_rx_dat_kind[p]);
      dat_arrived_beat[p].line <= hl_rx_dat_line[p];
      dat_arrived_beat[p].be   <= hl_rx_dat_be[p];
      dat_arrived_beat[p].data <= hl_rx_dat_data[p];
    end
    dat_beat <= dat_arrived_beat;
  end

  // Bank channels
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_if
    assign bank_req[b].valid = bank_req_valid[b];
    assign bank_req[b].req = bank_req_payload[b];
    assign bank_req_ready[b] = bank_req[b].ready;

    assign grant_valid[b] = bank[b].grant_valid;
    assign grant[b] = bank[b].grant;
    assign bank[b].grant_ready = grant_ready[b];

    assign snoop_in_valid[b] = bank[b].snoop_valid;
    assign snoop_in[b] = bank[b].snoop;
    assign bank[b].snoop_ready = snoop_in_ready[b];

    assign bank[b].goack_valid = goack_valid[b];
    assign bank[b].goack_line = goack_line[b];
    assign bank[b].snoop_done_valid = snoop_done_valid[b];
    assign bank[b].snoop_done = snoop_done[b];
  end

  // Ports
  for (genvar p = 0; p < NUM_HOST_PORTS; p++) begin : g_port
    logic goack_in;
    logic snoop_rsp_in;
    logic wdat_in;
    logic sdat_in;

    assign goack_in = rsp_valid[p] && (rsp_opcode[p] == HRSP_GOACK);
    assign snoop_rsp_in = rsp_valid[p]
        && ((rsp_opcode[p] == HRSP_RSPI) || (rsp_opcode[p] == HRSP_RSPS));
    assign rsp_opcode_fault[p] = rsp_valid[p] && !goack_in && !snoop_rsp_in;
    assign wdat_in = dat_valid[p] && (dat_beat[p].kind == HDAT_WRITE);
    assign sdat_in = dat_valid[p] && (dat_beat[p].kind == HDAT_SNOOP);

    akm_host_req_in #(
        .GRANT_SLOTS(GRANT_SLOTS)
    ) u_req_in (
        .clk(clk),
        .rst_n(rst_n),
        .traffic_enable(traffic_enable),
        .req_valid(req_valid[p]),
        .req_opcode(req_opcode[p]),
        .req_line(req_line[p]),
        .req_tenant(req_tenant[p]),
        .req_credit(req_credit[p]),
        .wdat_valid(wdat_in),
        .wdat_line(dat_beat[p].line),
        .wdat_be(dat_beat[p].be),
        .wdat_data(dat_beat[p].data),
        .wdat_credit(wdat_credit[p]),
        .answer_sent(answer_sent[p]),
        .out_valid(out_valid[p]),
        .out_req(out_req[p]),
        .out_pop(out_pop[p]),
        .req_fault(req_fault[p]),
        .wdat_fault(wdat_fault[p])
    );

    akm_host_grant_out u_grant_out (
        .clk(clk),
        .rst_n(rst_n),
        .grant_valid(queued_grant_valid[p]),
        .grant(queued_grant[p]),
        .grant_pop(queued_grant_pop[p]),
        .answer_sent(answer_sent[p]),
        .rsp_credit_in(tx_rsp_credit[p]),
        .dat_credit_in(tx_dat_credit[p]),
        .tx_rsp_valid(tx_rsp_valid[p]),
        .tx_rsp_opcode(hl_tx_rsp_opcode[p]),
        .tx_rsp_line(hl_tx_rsp_line[p]),
        .tx_dat_valid(tx_dat_valid[p]),
        .tx_dat_line(hl_tx_dat_line[p]),
        .tx_dat_data(hl_tx_dat_data[p]),
        .credit_fault(grant_credit_fault[p]),
        .goack_valid(goack_in),
        .goack_line(rsp_line[p]),
        .goack_fault(goack_fault[p]),
        .ack_valid(ack_valid[p]),
        .ack_line(ack_line[p]),
        .ack_taken(ack_taken[p])
    );

    akm_host_snoop u_snoop (
        .clk(clk),
        .rst_n(rst_n),
        .snoop_valid(snoop_offer[p]),
        .snoop(snoop_head),
        .snoop_pop(snoop_pop[p]),
        .snp_credit_in(tx_snp_credit[p]),
        .tx_snp_valid(tx_snp_valid[p]),
        .tx_snp_opcode(hl_tx_snp_opcode[p]),
        .tx_snp_line(hl_tx_snp_line[p]),
        .credit_fault(snoop_credit_fault[p]),
        .rsp_valid(snoop_rsp_in),
        .rsp_shared(rsp_opcode[p] == HRSP_RSPS),
        .rsp_dirty(rsp_dirty[p]),
        .rsp_line(rsp_line[p]),
        .rsp_fault(snoop_rsp_fault[p]),
        .sdat_valid(sdat_in),
        .sdat_line(dat_beat[p].line),
        .sdat_data(dat_beat[p].data),
        .sdat_fault(sdat_fault[p]),
        .done_valid(done_valid[p]),
        .done(done[p]),
        .done_taken(done_taken[p])
    );

    assign ack_bank[p] = bank_of(ack_line[p]);
    assign done_bank[p] = bank_of(done[p].line);

    assign report_valid[p*FAULTS_PER_PORT] = req_fault[p];
    assign report_valid[p*FAULTS_PER_PORT+1] = goack_fault[p] || snoop_rsp_fault[p]
        || rsp_opcode_fault[p];
    assign report_valid[p*FAULTS_PER_PORT+2] = wdat_fault[p] || sdat_fault[p];
    assign report_valid[p*FAULTS_PER_PORT+3] = grant_credit_fault[p] || snoop_credit_fault[p];
  end

  // The link flops clear on the first reset edge, so valids and credits are
  // also gated with rst_n to keep them low for the whole reset.
  assign hl_rx_req_credit = req_credit & {NUM_HOST_PORTS{rst_n}};
  assign hl_rx_dat_credit = wdat_credit & {NUM_HOST_PORTS{rst_n}};
  assign hl_tx_rsp_valid  = tx_rsp_valid & {NUM_HOST_PORTS{rst_n}};
  assign hl_tx_dat_valid  = tx_dat_valid & {NUM_HOST_PORTS{rst_n}};
  assign hl_tx_snp_valid  = tx_snp_valid & {NUM_HOST_PORTS{rst_n}};

  // Fault reports, one group per message channel of each port so that a
  // group has at most one report per cycle
  always_comb begin
    for (int p = 0; p < NUM_HOST_PORTS; p++) begin
      for (int k = 0; k < FAULTS_PER_PORT; k++) begin
        report[p*FAULTS_PER_PORT+k] = '0;
        report[p*FAULTS_PER_PORT+k].kind = FLT_HOST_UNEXPECTED;
        report[p*FAULTS_PER_PORT+k].source = FSRC_HOST;
      end
      report[p*FAULTS_PER_PORT].tenant = req_tenant[p];
      report[p*FAULTS_PER_PORT].line   = req_line[p];
      report[p*FAULTS_PER_PORT+1].line = rsp_line[p];
      report[p*FAULTS_PER_PORT+2].line = dat_beat[p].line;
    end
  end

  // Grants into per-port queues. Each queue can hold every answer its port
  // has reserved, so grants are never refused.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_grant
    logic [HOST_PORT_W-1:0] grant_port;

    assign grant_ready[b] = running;
    assign grant_port = host_port_of(grant[b].line);

    for (genvar p = 0; p < NUM_HOST_PORTS; p++) begin : g_port
      akm_host_grant_queue #(
          .DEPTH(GRANT_SLOTS)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .push_valid(grant_valid[b] && grant_ready[b] && (grant_port == HOST_PORT_W'(p))),
          .push_data(grant[b]),
          .pop_valid(queued_grant_valid[p][b]),
          .pop_ready(queued_grant_pop[p][b]),
          .pop_data(queued_grant[p][b])
      );
    end
  end

  // Snoops from the banks, one small queue each
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_snoop
    logic push_ready;

    akm_fifo #(
        .WIDTH($bits(akm_d2h_snp_t)),
        .DEPTH(SNOOP_FIFO_DEPTH)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(snoop_in_valid[b] && running),
        .push_ready(push_ready),
        .push_data(snoop_in[b]),
        .pop_valid(snoop_head_valid[b]),
        .pop_ready(snoop_pop[0][b] || snoop_pop[1][b]),
        .pop_data(snoop_head[b]),
        .count(snoop_count[b])
    );

    assign snoop_in_ready[b]  = running && push_ready;
    assign snoop_head_port[b] = host_port_of(snoop_head[b].line);

    for (genvar p = 0; p < NUM_HOST_PORTS; p++) begin : g_offer
      assign snoop_offer[p][b] = snoop_head_valid[b] && (snoop_head_port[b] == HOST_PORT_W'(p));
    end
  end

  // Requests of both ports into each bank channel. The choice is held while
  // the bank stalls so the offered request does not change.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_req_mux
    logic locked;
    logic locked_port;
    logic favour_port;
    logic pick;

    always_comb begin
      if (locked) begin
        pick = locked_port;
      end else if (out_valid[0][b] && out_valid[1][b]) begin
        pick = favour_port;
      end else begin
        pick = out_valid[1][b];
      end
    end

    assign bank_req_valid[b] = out_valid[0][b] || out_valid[1][b];
    assign bank_req_payload[b] = out_req[pick][b];
    assign out_pop[0][b] = bank_req_valid[b] && bank_req_ready[b] && !pick;
    assign out_pop[1][b] = bank_req_valid[b] && bank_req_ready[b] && pick;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        locked <= 1'b0;
        locked_port <= 1'b0;
        favour_port <= 1'b0;
      end else begin
        locked <= bank_req_valid[b] && !bank_req_ready[b];
        locked_port <= pick;
        if (bank_req_valid[b] && bank_req_ready[b]) begin
          favour_port <= !pick;
        end
      end
    end
  end

  // GoAcks and snoop results to the banks. The ports rarely meet on one bank;
  // when they do, the favoured port goes and the favour swaps.
  always_comb begin
    logic conflict;

    conflict = ack_valid[0] && ack_valid[1] && (ack_bank[0] == ack_bank[1]);
    ack_taken[0] = ack_valid[0] && (!conflict || !ack_priority);
    ack_taken[1] = ack_valid[1] && (!conflict || ack_priority);

    conflict = done_valid[0] && done_valid[1] && (done_bank[0] == done_bank[1]);
    done_taken[0] = done_valid[0] && (!conflict || !done_priority);
    done_taken[1] = done_valid[1] && (!conflict || done_priority);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_priority  <= 1'b0;
      done_priority <= 1'b0;
    end else begin
      if (ack_valid[0] && ack_valid[1] && (ack_bank[0] == ack_bank[1])) begin
        ack_priority <= !ack_priority;
      end
      if (done_valid[0] && done_valid[1] && (done_bank[0] == done_bank[1])) begin
        done_priority <= !done_priority;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_deliver
    logic [NUM_HOST_PORTS-1:0] ack_here;
    logic [NUM_HOST_PORTS-1:0] done_here;

    for (genvar p = 0; p < NUM_HOST_PORTS; p++) begin : g_port
      assign ack_here[p]  = ack_taken[p] && (ack_bank[p] == BANK_W'(b));
      assign done_here[p] = done_taken[p] && (done_bank[p] == BANK_W'(b));
    end

    assign goack_valid[b] = ack_here != '0;
    assign goack_line[b] = ack_here[1] ? ack_line[1] : ack_line[0];
    assign snoop_done_valid[b] = done_here != '0;
    assign snoop_done[b] = done_here[1] ? done[1] : done[0];
  end

  // Fault report
  akm_host_fault_queue #(
      .INPUTS(FAULT_INPUTS),
      .DEPTH (FAULT_QUEUE_DEPTH)
  ) u_fault_queue (
      .clk(clk),
      .rst_n(rst_n),
      .report_valid(report_valid),
      .report(report),
      .fault_valid(fault_valid),
      .fault(fault_report)
  );

  assign fault.valid = fault_valid;
  assign fault.fault = fault_report;

endmodule
