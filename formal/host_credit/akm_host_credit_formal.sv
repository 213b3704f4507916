// Formal harness for the credits of one host link port.
// The three blocks that own credits sit behind the same input registers as
// in akm_host_agent, and a host model counts the credits it holds on every
// channel. The host only sends with a credit in hand and never holds more
// than a credit counter can count.
module akm_host_credit_formal
  import akm_pkg::*;
#(
    parameter bit SLOT_CHECKS  = 1'b0,
    parameter bit ENTRY_CHECKS = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Request intake
    input logic                   traffic_enable,
    input logic                   host_req_valid,
    input logic [            2:0] req_opcode,
    input logic [LINE_ADDR_W-1:0] req_line,
    input logic [   TENANT_W-1:0] req_tenant,
    input logic                   host_dat_valid,
    input logic [LINE_ADDR_W-1:0] wdat_line,
    input logic [     STRB_W-1:0] wdat_be,
    input logic [     DATA_W-1:0] wdat_data,
    input logic                   answer_sent,
    input logic [  NUM_BANKS-1:0] out_pop,

    // Grants
    input logic                              grant_valid,
    input akm_host_grant_t [  NUM_BANKS-1:0] grant,
    input logic            [  NUM_BANKS-1:0] grant_ready_mask,
    input logic                              host_rsp_credit,
    input logic                              host_dat_credit,
    input logic                              goack_valid,
    input logic            [LINE_ADDR_W-1:0] goack_line,
    input logic                              ack_taken,

    // Snoops
    input logic         [  NUM_BANKS-1:0] snoop_valid,
    input akm_d2h_snp_t [  NUM_BANKS-1:0] snoop,
    input logic                           host_snp_credit,
    input logic                           snoop_rsp_valid,
    input logic                           snoop_rsp_shared,
    input logic                           snoop_rsp_dirty,
    input logic         [LINE_ADDR_W-1:0] snoop_rsp_line,
    input logic                           sdat_valid,
    input logic         [LINE_ADDR_W-1:0] sdat_line,
    input logic         [     DATA_W-1:0] sdat_data,
    input logic                           done_taken
);

  localparam int unsigned GRANT_SLOTS = 32;
  localparam int unsigned REQ_SLOTS = HOST_REQ_CREDITS;
  localparam int unsigned VIEW_W = HOST_CREDIT_W + 1;
  localparam logic [VIEW_W-1:0] HOST_HOLD_MAX = VIEW_W'((1 << HOST_CREDIT_W) - 1);

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Link input registers, as in akm_host_agent
  logic req_valid;
  logic dat_arrived;
  logic wdat_valid;
  logic rsp_credit_in;
  logic dat_credit_in;
  logic snp_credit_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      dat_arrived <= 1'b0;
      wdat_valid <= 1'b0;
      rsp_credit_in <= 1'b0;
      dat_credit_in <= 1'b0;
      snp_credit_in <= 1'b0;
    end else begin
      req_valid <= host_req_valid;
      dat_arrived <= host_dat_valid;
      wdat_valid <= dat_arrived;
      rsp_credit_in <= host_rsp_credit;
      dat_credit_in <= host_dat_credit;
      snp_credit_in <= host_snp_credit;
    end
  end

  // Request intake
  logic req_credit;
  logic wdat_credit;
  logic [NUM_BANKS-1:0] out_valid;
  akm_line_req_t [NUM_BANKS-1:0] out_req;
  logic req_fault;
  logic wdat_fault;

  akm_host_req_in #(
      .GRANT_SLOTS(GRANT_SLOTS)
  ) u_req_in (
      .clk(clk),
      .rst_n(rst_n),
      .traffic_enable(traffic_enable),
      .req_valid(req_valid),
      .req_opcode(req_opcode),
      .req_line(req_line),
      .req_tenant(req_tenant),
      .req_credit(req_credit),
      .wdat_valid(wdat_valid),
      .wdat_line(wdat_line),
      .wdat_be(wdat_be),
      .wdat_data(wdat_data),
      .wdat_credit(wdat_credit),
      .answer_sent(answer_sent),
      .out_valid(out_valid),
      .out_req(out_req),
      .out_pop(out_pop),
      .req_fault(req_fault),
      .wdat_fault(wdat_fault)
  );

  // Grants
  logic [NUM_BANKS-1:0] grant_pop;
  logic grant_answer_sent;
  logic tx_rsp_valid;
  logic [1:0] tx_rsp_opcode;
  logic [LINE_ADDR_W-1:0] tx_rsp_line;
  logic tx_dat_valid;
  logic [LINE_ADDR_W-1:0] tx_dat_line;
  logic [DATA_W-1:0] tx_dat_data;
  logic grant_credit_fault;
  logic goack_fault;
  logic ack_valid;
  logic [LINE_ADDR_W-1:0] ack_line;

  akm_host_grant_out u_grant_out (
      .clk(clk),
      .rst_n(rst_n),
      .grant_valid({NUM_BANKS{grant_valid}} & grant_ready_mask),
      .grant(grant),
      .grant_pop(grant_pop),
      .answer_sent(grant_answer_sent),
      .rsp_credit_in(rsp_credit_in),
      .dat_credit_in(dat_credit_in),
      .tx_rsp_valid(tx_rsp_valid),
      .tx_rsp_opcode(tx_rsp_opcode),
      .tx_rsp_line(tx_rsp_line),
      .tx_dat_valid(tx_dat_valid),
      .tx_dat_line(tx_dat_line),
      .tx_dat_data(tx_dat_data),
      .credit_fault(grant_credit_fault),
      .goack_valid(goack_valid),
      .goack_line(goack_line),
      .goack_fault(goack_fault),
      .ack_valid(ack_valid),
      .ack_line(ack_line),
      .ack_taken(ack_taken)
  );

  // Snoops
  logic [NUM_BANKS-1:0] snoop_pop;
  logic tx_snp_valid;
  logic tx_snp_opcode;
  logic [LINE_ADDR_W-1:0] tx_snp_line;
  logic snoop_credit_fault;
  logic snoop_rsp_fault;
  logic sdat_fault;
  logic done_valid;
  akm_snoop_done_t done;

  akm_host_snoop u_snoop (
      .clk(clk),
      .rst_n(rst_n),
      .snoop_valid(snoop_valid),
      .snoop(snoop),
      .snoop_pop(snoop_pop),
      .snp_credit_in(snp_credit_in),
      .tx_snp_valid(tx_snp_valid),
      .tx_snp_opcode(tx_snp_opcode),
      .tx_snp_line(tx_snp_line),
      .credit_fault(snoop_credit_fault),
      .rsp_valid(snoop_rsp_valid),
      .rsp_shared(snoop_rsp_shared),
      .rsp_dirty(snoop_rsp_dirty),
      .rsp_line(snoop_rsp_line),
      .rsp_fault(snoop_rsp_fault),
      .sdat_valid(sdat_valid),
      .sdat_line(sdat_line),
      .sdat_data(sdat_data),
      .sdat_fault(sdat_fault),
      .done_valid(done_valid),
      .done(done),
      .done_taken(done_taken)
  );

  // Host model: credits held on each channel
  logic [VIEW_W-1:0] host_req_credits;
  logic [VIEW_W-1:0] host_wdat_credits;
  logic [VIEW_W-1:0] host_rsp_credits;
  logic [VIEW_W-1:0] host_dat_credits;
  logic [VIEW_W-1:0] host_snp_credits;
  logic [VIEW_W-1:0] answers_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_req_credits <= '0;
      host_wdat_credits <= '0;
      host_rsp_credits <= '0;
      host_dat_credits <= '0;
      host_snp_credits <= '0;
      answers_owed <= '0;
    end else begin
      host_req_credits <= host_req_credits + VIEW_W'(req_credit) - VIEW_W'(host_req_valid);
      host_wdat_credits <= host_wdat_credits + VIEW_W'(wdat_credit) - VIEW_W'(host_dat_valid);
      host_rsp_credits <= host_rsp_credits + VIEW_W'(host_rsp_credit) - VIEW_W'(tx_rsp_valid);
      host_dat_credits <= host_dat_credits + VIEW_W'(host_dat_credit) - VIEW_W'(tx_dat_valid);
      host_snp_credits <= host_snp_credits + VIEW_W'(host_snp_credit) - VIEW_W'(tx_snp_valid);
      answers_owed <= answers_owed + VIEW_W'(req_valid) - VIEW_W'(answer_sent);
    end
  end

  // Host and neighbour behaviour
  always_comb begin
    if (rst_n) begin
      assume (!host_req_valid || (host_req_credits != '0));
      assume (!req_valid || (req_opcode <= HREQ_CLEANEVICT));
      assume (!host_dat_valid || (host_wdat_credits != '0));
      assume (!host_rsp_credit || (host_rsp_credits < HOST_HOLD_MAX));
      assume (!host_dat_credit || (host_dat_credits < HOST_HOLD_MAX));
      assume (!host_snp_credit || (host_snp_credits < HOST_HOLD_MAX));
      assume (!answer_sent || (answers_owed != '0));
      assume ((out_pop & ~out_valid) == '0);
      assume (!ack_taken || ack_valid);
      assume (!done_taken || done_valid);
    end
  end

  // Properties: tx only with a credit
  always_comb begin
    if (rst_n) begin
      tx_rsp_has_credit : assert (!tx_rsp_valid || (host_rsp_credits != '0));
      tx_dat_has_credit : assert (!tx_dat_valid || (host_dat_credits != '0));
      tx_snp_has_credit : assert (!tx_snp_valid || (host_snp_credits != '0));
    end
  end

  // Properties: rx credits never pass the buffer entries behind them
  logic [VIEW_W-1:0] req_credits_out;
  logic [VIEW_W-1:0] wdat_credits_out;
  int unsigned slots_in_use;

  assign req_credits_out = host_req_credits + VIEW_W'(req_credit) + VIEW_W'(req_valid);
  assign wdat_credits_out = host_wdat_credits + VIEW_W'(wdat_credit) + VIEW_W'(dat_arrived)
      + VIEW_W'(wdat_valid);

  always_comb begin
    slots_in_use = 0;
    for (int i = 0; i < REQ_SLOTS; i++) begin
      slots_in_use += int'(u_req_in.slot_valid[i]);
    end
  end

  always_comb begin
    if (rst_n) begin
      request_credits_bound : assert (32'(req_credits_out) + 32'(u_req_in.slots_used) <= REQ_SLOTS);
      answer_credits_bound : assert (32'(req_credits_out) + 32'(answers_owed) <= GRANT_SLOTS);
      request_has_credit : assert (!req_valid || u_req_in.req_has_credit);
    end
  end

  // Induction strengthening: the blocks count exactly the credits the host
  // holds, the host counts stay in the counter ranges, a credit pulse of the
  // last cycle is already with the host, and every used entry waits in one
  // bank queue
  int unsigned queued_total;

  always_comb begin
    queued_total = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      queued_total += 32'(u_req_in.queue_count[b]);
    end
  end

  logic req_credit_before;
  logic wdat_credit_before;
  logic wdat_credit_two_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_credit_before <= 1'b0;
      wdat_credit_before <= 1'b0;
      wdat_credit_two_before <= 1'b0;
    end else begin
      req_credit_before <= req_credit;
      wdat_credit_before <= wdat_credit;
      wdat_credit_two_before <= wdat_credit_before;
    end
  end

  always_comb begin
    if (rst_n) begin
      rsp_counter_matches :
      assert (host_rsp_credits == VIEW_W'(u_grant_out.rsp_credits)
          + VIEW_W'(rsp_credit_in) + VIEW_W'(tx_rsp_valid));
      dat_counter_matches :
      assert (host_dat_credits == VIEW_W'(u_grant_out.dat_credits)
          + VIEW_W'(dat_credit_in) + VIEW_W'(tx_dat_valid));
      snp_counter_matches :
      assert (host_snp_credits == VIEW_W'(u_snoop.snp_credits)
          + VIEW_W'(snp_credit_in) + VIEW_W'(tx_snp_valid));
      req_counter_matches : assert (req_credits_out == VIEW_W'(u_req_in.req_credits_held));
      answers_match : assert (answers_owed == VIEW_W'(u_req_in.answers_reserved));
      queues_hold_slots : assert (queued_total == 32'(u_req_in.slots_used));
      req_seen_matches : assert (u_req_in.req_credit_seen == req_credit_before);
      host_req_covers_seen : assert (host_req_credits >= VIEW_W'(req_credit_before));
      host_req_in_range : assert (32'(host_req_credits) <= REQ_SLOTS);
      host_rsp_in_range : assert (host_rsp_credits <= HOST_HOLD_MAX);
      host_dat_in_range : assert (host_dat_credits <= HOST_HOLD_MAX);
      host_snp_in_range : assert (host_snp_credits <= HOST_HOLD_MAX);
      wdat_seen_matches :
      assert (u_req_in.wdat_credit_seen == {wdat_credit_two_before, wdat_credit_before});
    end
  end

  // Entry checks by induction. Each used entry notes the bank queue and the
  // word it was written to, and every held queue word must name a used entry
  // that points back at that word. Two held words can then never name one
  // entry, without counting entries against words.
  localparam int unsigned POS_W = $clog2(REQ_SLOTS);

  if (ENTRY_CHECKS || SLOT_CHECKS) begin : g_entry_checks
    logic [REQ_SLOTS-1:0][BANK_W-1:0] entry_bank;
    logic [REQ_SLOTS-1:0][POS_W-1:0] entry_word;
    logic [NUM_BANKS-1:0][POS_W-1:0] write_word;
    logic [NUM_BANKS-1:0][POS_W-1:0] read_word;
    logic [NUM_BANKS-1:0][POS_W:0] held;
    logic entry_free_ok;
    logic slots_ok;

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      assign write_word[b] = u_req_in.g_queue[b].u_queue.write_pointer;
      assign read_word[b] = u_req_in.g_queue[b].u_queue.read_pointer;
      assign held[b] = u_req_in.g_queue[b].u_queue.count;
    end

    always_ff @(posedge clk) begin
      if (u_req_in.req_accept) begin
        entry_bank[u_req_in.free_slot] <= u_req_in.req_bank;
        entry_word[u_req_in.free_slot] <= write_word[u_req_in.req_bank];
      end
    end

    assign entry_free_ok = !req_valid
        || (u_req_in.req_accept && !u_req_in.slot_valid[u_req_in.free_slot]);
    assign slots_ok = slots_in_use == 32'(u_req_in.slots_used);

    // The slots task takes these as proved by the entries task
    always_comb begin
      if (rst_n) begin
        if (ENTRY_CHECKS) begin
          request_entry_free : assert (entry_free_ok);
          slots_match : assert (slots_ok);
        end else begin
          request_entry_free_proved : assume (entry_free_ok);
          slots_match_proved : assume (slots_ok);
        end
      end
    end

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_queue_words
      logic pointers_ok;

      assign pointers_ok = (32'(held[b]) <= REQ_SLOTS)
          && (write_word[b] == POS_W'(32'(read_word[b]) + 32'(held[b])));

      always_comb begin
        if (rst_n) begin
          if (ENTRY_CHECKS) begin
            queue_pointers : assert (pointers_ok);
          end else begin
            queue_pointers_proved : assume (pointers_ok);
          end
        end
      end

      for (genvar word = 0; word < REQ_SLOTS; word++) begin : g_word
        logic live;
        logic [POS_W-1:0] entry;
        logic names_ok;

        assign live = (POS_W + 1)'(POS_W'(word - 32'(read_word[b]))) < held[b];
        assign entry = u_req_in.g_queue[b].u_queue.storage[word];
        assign names_ok = !live || (u_req_in.slot_valid[entry]
            && (entry_bank[entry] == BANK_W'(b)) && (entry_word[entry] == POS_W'(word)));

        always_comb begin
          if (rst_n) begin
            if (ENTRY_CHECKS) begin
              word_names_entry : assert (names_ok);
            end else begin
              word_names_entry_proved : assume (names_ok);
            end
          end
        end
      end
    end
  end

  // Write data by induction, on top of the entry checks. Every held word of
  // the wait queue names a used write without data that points back at it.
  // The writes without data and the stored beats are counted against the wait
  // queue count and wdat_stored, which is a popcount of entry bits and needs
  // no count of words.
  if (SLOT_CHECKS) begin : g_slot_checks
    logic [REQ_SLOTS-1:0][POS_W-1:0] wait_word;
    logic [POS_W-1:0] wait_write_word;
    logic [POS_W-1:0] wait_read_word;
    logic [POS_W:0] wait_held;
    logic [REQ_SLOTS-1:0] waiting;
    logic [REQ_SLOTS-1:0] stored;
    int unsigned waiting_total;
    int unsigned stored_total;

    assign wait_write_word = u_req_in.u_wait_queue.write_pointer;
    assign wait_read_word = u_req_in.u_wait_queue.read_pointer;
    assign wait_held = u_req_in.u_wait_queue.count;
    assign waiting = u_req_in.slot_valid & u_req_in.slot_write & ~u_req_in.slot_has_data;
    assign stored = u_req_in.slot_valid & u_req_in.slot_write & u_req_in.slot_has_data;

    always_ff @(posedge clk) begin
      if (u_req_in.wait_push) begin
        wait_word[u_req_in.free_slot] <= wait_write_word;
      end
    end

    always_comb begin
      waiting_total = 0;
      stored_total  = 0;
      for (int i = 0; i < REQ_SLOTS; i++) begin
        waiting_total += int'(waiting[i]);
        stored_total += int'(stored[i]);
      end
    end

    // Properties
    always_comb begin
      if (rst_n) begin
        wdat_counter_matches : assert (wdat_credits_out == VIEW_W'(u_req_in.wdat_credits_held));
        write_beat_has_credit : assert (!wdat_valid || u_req_in.wdat_has_credit);
        write_credits_bound :
        assert (32'(wdat_credits_out) + 32'(u_req_in.wdat_stored) <= HOST_WDATA_CREDITS);
      end
    end

    // Helpers
    always_comb begin
      if (rst_n) begin
        host_wdat_in_range : assert (32'(host_wdat_credits) <= HOST_WDATA_CREDITS);
        host_wdat_covers_seen : assert (host_wdat_credits >= VIEW_W'(wdat_credit_before));
        host_wdat_covers_two :
        assert (host_wdat_credits + VIEW_W'(dat_arrived)
            >= VIEW_W'(wdat_credit_before) + VIEW_W'(wdat_credit_two_before));
        wait_pointers :
        assert ((32'(wait_held) <= REQ_SLOTS)
            && (wait_write_word == POS_W'(32'(wait_read_word) + 32'(wait_held))));
        waiting_matches : assert (waiting_total == 32'(wait_held));
        stored_matches : assert (stored_total == 32'(u_req_in.wdat_stored));
      end
    end

    // Reach: a cover run fills the buffer with writes and their data
    always_comb begin
      if (rst_n) begin
        buffer_full_reached :
        cover ((32'(u_req_in.slots_used) == REQ_SLOTS)
            && (32'(u_req_in.wdat_stored) == HOST_WDATA_CREDITS));
      end
    end

    for (genvar word = 0; word < REQ_SLOTS; word++) begin : g_wait_word
      logic live;
      logic [POS_W-1:0] entry;

      assign live  = (POS_W + 1)'(POS_W'(word - 32'(wait_read_word))) < wait_held;
      assign entry = u_req_in.u_wait_queue.storage[word];

      always_comb begin
        if (rst_n) begin
          wait_word_names_write :
          assert (!live || (waiting[entry] && (wait_word[entry] == POS_W'(word))));
        end
      end
    end
  end

endmodule
