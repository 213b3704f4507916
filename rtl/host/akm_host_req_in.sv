// Host requests of one port on their way to the banks.
// Every accepted request takes a buffer entry and joins the in-order queue of
// its bank. A WrLine or DirtyEvict is paired with the next WRITE beat and can
// only leave once its data is in. One request per cycle leaves, round-robin
// over the banks, through a small output queue per bank, so a bank that stalls
// holds back only its own queue.
module akm_host_req_in
  import akm_pkg::*;
#(
    parameter  int unsigned GRANT_SLOTS  = 32,
    localparam int unsigned SLOT_COUNT_W = $clog2(GRANT_SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic traffic_enable,

    input  logic                   req_valid,
    input  logic [            2:0] req_opcode,
    input  logic [LINE_ADDR_W-1:0] req_line,
    input  logic [   TENANT_W-1:0] req_tenant,
    output logic                   req_credit,

    input  logic                   wdat_valid,
    input  logic [LINE_ADDR_W-1:0] wdat_line,
    input  logic [     STRB_W-1:0] wdat_be,
    input  logic [     DATA_W-1:0] wdat_data,
    output logic                   wdat_credit,

    input logic answer_sent,

    output logic          [NUM_BANKS-1:0] out_valid,
    output akm_line_req_t [NUM_BANKS-1:0] out_req,
    input  logic          [NUM_BANKS-1:0] out_pop,

    output logic req_fault,
    output logic wdat_fault
);

  localparam int unsigned REQ_SLOTS = HOST_REQ_CREDITS;
  localparam int unsigned SLOT_W = $clog2(REQ_SLOTS);
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_SLOTS + 1);
  localparam int unsigned WDATA_COUNT_W = $clog2(HOST_WDATA_CREDITS + 1);
  localparam int unsigned WDATA_W = STRB_W + DATA_W;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned REQ_W = $bits(akm_line_req_t);

  typedef logic [SLOT_W-1:0] slot_t;

  // Request buffer
  logic [REQ_SLOTS-1:0] slot_valid;
  logic [REQ_SLOTS-1:0] slot_has_data;
  logic [REQ_SLOTS-1:0] slot_write;
  akm_op_e slot_op[REQ_SLOTS];
  logic [LINE_ADDR_W-1:0] slot_line[REQ_SLOTS];
  logic [TENANT_W-1:0] slot_tenant[REQ_SLOTS];

  // Accounting
  logic [REQ_COUNT_W-1:0] req_credits_held;
  logic [REQ_COUNT_W-1:0] slots_used;
  logic [SLOT_COUNT_W-1:0] answers_reserved;
  logic [WDATA_COUNT_W-1:0] wdat_credits_held;
  logic [WDATA_COUNT_W-1:0] wdat_stored;
  logic req_give;
  logic wdat_give;
  logic req_credit_seen;
  logic [1:0] wdat_credit_seen;

  // Request intake
  logic req_has_credit;
  logic req_opcode_known;
  logic req_accept;
  logic req_is_write;
  akm_op_e req_op;
  logic [BANK_W-1:0] req_bank;
  slot_t free_slot;

  // Queues. The credits keep every one of them from filling, so their
  // push_ready outputs are only checked.
  logic [NUM_BANKS-1:0] queue_push_ready;
  logic [REQ_COUNT_W-1:0] queue_count[NUM_BANKS];
  logic wait_push;
  logic wait_push_ready;
  logic [REQ_COUNT_W-1:0] wait_count;
  logic [NUM_BANKS-1:0] out_push;
  logic [NUM_BANKS-1:0] out_push_ready;

  // Write data pairing
  logic wait_valid;
  slot_t wait_slot;
  logic wdat_has_credit;
  logic wdat_match;
  logic wdat_accept;

  // Issue
  logic [NUM_BANKS-1:0] queue_valid;
  slot_t queue_slot[NUM_BANKS];
  logic [NUM_BANKS-1:0] queue_push;
  logic [NUM_BANKS-1:0] issue_ready;
  logic [NUM_BANKS-1:0] issue_grant;
  logic [BANK_W-1:0] issue_bank;
  logic issue;
  slot_t issue_slot;
  logic issue_write;
  logic [OUT_COUNT_W-1:0] out_count[NUM_BANKS];

  // Pending stage, data read from the RAM
  logic pend_valid;
  logic [BANK_W-1:0] pend_bank;
  logic pend_write;
  akm_op_e pend_op;
  logic [LINE_ADDR_W-1:0] pend_line;
  logic [TENANT_W-1:0] pend_tenant;
  logic [WDATA_W-1:0] pend_wdata;
  akm_line_req_t pend_req;

  // Decode
  always_comb begin
    req_opcode_known = 1'b1;
    req_is_write = 1'b0;
    req_op = OP_H_RDSHARED;
    case (req_opcode)
      HREQ_RDSHARED: req_op = OP_H_RDSHARED;
      HREQ_RDOWN: req_op = OP_H_RDOWN;
      HREQ_WRLINE: begin
        req_op = OP_H_WRLINE;
        req_is_write = 1'b1;
      end
      HREQ_DIRTYEVICT: begin
        req_op = OP_H_DIRTYEVICT;
        req_is_write = 1'b1;
      end
      HREQ_CLEANEVICT: req_op = OP_H_CLEANEVICT;
      default: req_opcode_known = 1'b0;
    endcase
  end

  assign req_bank = bank_of(req_line);
  // The count includes credits the host cannot have used yet: the pulse on
  // the wire and the one before it. Leave them out so that a message sent
  // ahead of its credit is caught as such.
  assign req_has_credit = req_credits_held
      > (REQ_COUNT_W'(req_credit) + REQ_COUNT_W'(req_credit_seen));
  assign req_accept = req_valid && req_has_credit && req_opcode_known;
  assign req_fault = req_valid && !req_accept;

  // Lowest free entry. A request only comes with a credit, and a credit
  // stands for a free entry, so one is always found.
  always_comb begin
    free_slot = '0;
    for (int i = REQ_SLOTS - 1; i >= 0; i--) begin
      if (!slot_valid[i]) begin
        free_slot = slot_t'(i);
      end
    end
  end

  // Per-bank request order
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_queue
    assign queue_push[b] = req_accept && (req_bank == BANK_W'(b));

    akm_fifo #(
        .WIDTH(SLOT_W),
        .DEPTH(REQ_SLOTS)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(queue_push[b]),
        .push_ready(queue_push_ready[b]),
        .push_data(free_slot),
        .pop_valid(queue_valid[b]),
        .pop_ready(issue_grant[b]),
        .pop_data(queue_slot[b]),
        .count(queue_count[b])
    );
  end

  // Writes waiting for data, in request order
  assign wait_push = req_accept && req_is_write;

  akm_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(REQ_SLOTS)
  ) u_wait_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(wait_push),
      .push_ready(wait_push_ready),
      .push_data(free_slot),
      .pop_valid(wait_valid),
      .pop_ready(wdat_accept),
      .pop_data(wait_slot),
      .count(wait_count)
  );

  // WRITE beats pair with the oldest write still waiting. A beat for another
  // line is dropped and the write keeps waiting for its own beat.
  // A beat is looked at one stage later than a request, so one more pulse is
  // left out
  assign wdat_has_credit = wdat_credits_held > (WDATA_COUNT_W'(wdat_credit)
      + WDATA_COUNT_W'(wdat_credit_seen[0]) + WDATA_COUNT_W'(wdat_credit_seen[1]));
  assign wdat_match = wait_valid && (slot_line[wait_slot] == wdat_line);
  assign wdat_accept = wdat_valid && wdat_has_credit && wdat_match;
  assign wdat_fault = wdat_valid && !wdat_accept;

  akm_ram_1r1w #(
      .WIDTH(WDATA_W),
      .DEPTH(REQ_SLOTS)
  ) u_wdata_ram (
      .clk(clk),
      .we(wdat_accept),
      .waddr(wait_slot),
      .wdata({wdat_be, wdat_data}),
      .re(issue && issue_write),
      .raddr(issue_slot),
      .rdata(pend_wdata)
  );

  // Issue, one request per cycle
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_issue
    logic head_has_data;
    logic out_has_room;

    assign head_has_data = !slot_write[queue_slot[b]] || slot_has_data[queue_slot[b]];

    // The pending stage may be on its way into this queue
    always_comb begin
      if (pend_valid && (pend_bank == BANK_W'(b))) begin
        out_has_room = (out_count[b] < OUT_COUNT_W'(OUT_DEPTH - 1));
      end else begin
        out_has_room = (out_count[b] < OUT_COUNT_W'(OUT_DEPTH));
      end
    end

    assign issue_ready[b] = queue_valid[b] && head_has_data && out_has_room;
  end

  akm_rr_arb #(
      .N(NUM_BANKS)
  ) u_issue_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(issue_ready),
      .advance(1'b1),
      .grant(issue_grant),
      .grant_idx(issue_bank),
      .grant_valid(issue)
  );

  assign issue_slot  = queue_slot[issue_bank];
  assign issue_write = slot_write[issue_slot];

  // Request buffer entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_has_data <= '0;
    end else begin
      if (issue) begin
        slot_valid[issue_slot] <= 1'b0;
      end
      if (req_accept) begin
        slot_valid[free_slot] <= 1'b1;
        slot_has_data[free_slot] <= 1'b0;
      end
      if (wdat_accept) begin
        slot_has_data[wait_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept) begin
      slot_write[free_slot] <= req_is_write;
      slot_op[free_slot] <= req_op;
      slot_line[free_slot] <= req_line;
      slot_tenant[free_slot] <= req_tenant;
    end
  end

  // Pending stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
      pend_bank  <= '0;
      pend_write <= 1'b0;
    end else begin
      pend_valid <= issue;
      if (issue) begin
        pend_bank  <= issue_bank;
        pend_write <= issue_write;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pend_op <= slot_op[issue_slot];
      pend_line <= slot_line[issue_slot];
      pend_tenant <= slot_tenant[issue_slot];
    end
  end

  always_comb begin
    pend_req = '0;
    pend_req.op = pend_op;
    pend_req.src = SRC_HOST;
    pend_req.line = pend_line;
    pend_req.tenant = pend_tenant;
    if (pend_write) begin
      pend_req.be   = pend_wdata[WDATA_W-1:DATA_W];
      pend_req.data = pend_wdata[DATA_W-1:0];
    end
  end

  // Output queue per bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_out
    assign out_push[b] = pend_valid && (pend_bank == BANK_W'(b));

    akm_fifo #(
        .WIDTH(REQ_W),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(out_push[b]),
        .push_ready(out_push_ready[b]),
        .push_data(pend_req),
        .pop_valid(out_valid[b]),
        .pop_ready(out_pop[b]),
        .pop_data(out_req[b]),
        .count(out_count[b])
    );
  end

  // Credits. A credit goes out only while the buffer entry and the answer
  // space it promises are both free, counting credits the host still holds.
  assign req_give = traffic_enable
      && ((req_credits_held + slots_used) < REQ_COUNT_W'(REQ_SLOTS))
      && ((SLOT_COUNT_W'(req_credits_held) + answers_reserved) < SLOT_COUNT_W'(GRANT_SLOTS));
  assign wdat_give = traffic_enable
      && ((wdat_credits_held + wdat_stored) < WDATA_COUNT_W'(HOST_WDATA_CREDITS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_credit <= 1'b0;
      wdat_credit <= 1'b0;
      req_credit_seen <= 1'b0;
      wdat_credit_seen <= '0;
      req_credits_held <= '0;
      slots_used <= '0;
      answers_reserved <= '0;
      wdat_credits_held <= '0;
      wdat_stored <= '0;
    end else begin
      req_credit <= req_give;
      wdat_credit <= wdat_give;
      req_credit_seen <= req_credit;
      wdat_credit_seen <= {wdat_credit_seen[0], wdat_credit};
      req_credits_held <= req_credits_held + REQ_COUNT_W'(req_give)
          - REQ_COUNT_W'(req_valid && req_has_credit);
      slots_used <= slots_used + REQ_COUNT_W'(req_accept) - REQ_COUNT_W'(issue);
      answers_reserved <= answers_reserved + SLOT_COUNT_W'(req_accept) - SLOT_COUNT_W'(answer_sent);
      wdat_credits_held <= wdat_credits_held + WDATA_COUNT_W'(wdat_give)
          - WDATA_COUNT_W'(wdat_valid && wdat_has_credit);
      wdat_stored <= wdat_stored + WDATA_COUNT_W'(wdat_accept)
          - WDATA_COUNT_W'(issue && issue_write);
    end
  end

endmodule
