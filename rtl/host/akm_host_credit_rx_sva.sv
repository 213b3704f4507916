// Checker bound to akm_host_req_in: rx credits never pass the entries behind them.
module akm_host_credit_rx_sva
  import akm_pkg::*;
#(
    parameter int unsigned GRANT_SLOTS = 32,
    parameter int unsigned WDATA_COUNT_W = 5,
    parameter int unsigned SLOT_W = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        req_valid,
    input logic                        req_credit,
    input logic                        req_opcode_known,
    input logic                        req_accept,
    input logic [HOST_REQ_CREDITS-1:0] slot_valid,
    input logic [          SLOT_W-1:0] free_slot,
    input logic                        answer_sent,
    input logic                        wdat_valid,
    input logic                        wdat_credit,
    input logic                        wdat_has_credit,
    input logic [   WDATA_COUNT_W-1:0] wdat_stored,
    input logic                        wdat_fault,
    input logic [          BANK_W-1:0] req_bank,
    input logic [HOST_REQ_CREDITS-1:0] slot_write,
    input logic [HOST_REQ_CREDITS-1:0] slot_has_data,
    input logic [                 1:0] wdat_credit_seen,
    input logic                        wait_push,
    input logic [          SLOT_W-1:0] wait_write_word,
    input logic [          SLOT_W-1:0] wait_read_word,
    input logic [            SLOT_W:0] wait_held,
    input logic [          SLOT_W-1:0] wait_storage    [HOST_REQ_CREDITS]
);

  // Credits given and not yet used, counted from the unit's own pins. A
  // message still in the link input registers holds its credit until it
  // arrives here.
  int req_given;
  int wdat_given;
  int answers_owed;
  int req_out;
  int wdat_out;

  assign req_out  = req_given + int'(req_credit);
  assign wdat_out = wdat_given + int'(wdat_credit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_given <= 0;
      wdat_given <= 0;
      answers_owed <= 0;
    end else begin
      req_given <= req_out - int'(req_valid);
      wdat_given <= wdat_out - int'(wdat_valid);
      answers_owed <= answers_owed + int'(req_accept) - int'(answer_sent);
    end
  end

  request_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_out > 0 && req_opcode_known |-> req_accept && !slot_valid[free_slot])
  else $error("%m: credited request found no free entry");

  request_credits_bound :
  assert property (@(posedge clk) disable iff (!rst_n) req_out + $countones(
      slot_valid
  ) <= int'(HOST_REQ_CREDITS))
  else $error("%m: %0d request credits out with %0d entries used", req_out, $countones(slot_valid));

  answer_credits_bound :
  assert property (@(posedge clk) disable iff (!rst_n) req_out + answers_owed <= int'(GRANT_SLOTS))
  else $error("%m: %0d request credits out with %0d answers owed", req_out, answers_owed);

  write_beat_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      wdat_valid && wdat_out > 0 |-> wdat_has_credit)
  else $error("%m: credited write beat refused");

  write_credits_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      wdat_out + int'(wdat_stored) <= int'(HOST_WDATA_CREDITS))
  else $error("%m: %0d write-data credits out with %0d beats stored", wdat_out, wdat_stored);

  // Entry helpers of the formal proof. Every held word of a bank queue names
  // a used entry that was written to that queue and word. The queues are read
  // by upward reference because a bind connection cannot index a generate
  // block by a loop variable.
  logic [BANK_W-1:0] entry_bank[HOST_REQ_CREDITS];
  logic [SLOT_W-1:0] entry_word[HOST_REQ_CREDITS];
  logic [SLOT_W-1:0] bank_write_word[NUM_BANKS];

  always_ff @(posedge clk) begin
    if (req_accept) begin
      entry_bank[free_slot] <= req_bank;
      entry_word[free_slot] <= bank_write_word[req_bank];
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [SLOT_W-1:0] read_word;
    logic [SLOT_W-1:0] write_word;
    logic [  SLOT_W:0] held;

    assign read_word          = akm_host_req_in.g_queue[b].u_queue.read_pointer;
    assign write_word         = akm_host_req_in.g_queue[b].u_queue.write_pointer;
    assign held               = akm_host_req_in.g_queue[b].u_queue.count;
    assign bank_write_word[b] = write_word;

    queue_pointers :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(held) <= int'(HOST_REQ_CREDITS)
        && write_word == SLOT_W'(int'(read_word) + int'(held)))
    else $error("%m: bank queue %0d pointers and count disagree", b);

    for (genvar word = 0; word < HOST_REQ_CREDITS; word++) begin : g_word
      logic live;
      logic [SLOT_W-1:0] entry;

      assign live  = (SLOT_W + 1)'(SLOT_W'(word - int'(read_word))) < held;
      assign entry = akm_host_req_in.g_queue[b].u_queue.storage[word];

      word_names_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          live |-> slot_valid[entry] && entry_bank[entry] == BANK_W'(b)
          && entry_word[entry] == SLOT_W'(word))
      else $error("%m: bank queue %0d word %0d names entry %0d", b, word, entry);
    end
  end

  // Write-data helpers of the formal proof
  logic [HOST_REQ_CREDITS-1:0] waiting;
  logic [HOST_REQ_CREDITS-1:0] stored;
  logic [SLOT_W-1:0] wait_word[HOST_REQ_CREDITS];

  assign waiting = slot_valid & slot_write & ~slot_has_data;
  assign stored  = slot_valid & slot_write & slot_has_data;

  always_ff @(posedge clk) begin
    if (wait_push) begin
      wait_word[free_slot] <= wait_write_word;
    end
  end

  // A beat that arrives here was sent a cycle or more after its credit
  // reached the host, so the last two credit pulses are still unused. A host
  // that breaks that rule (the fault tests) makes the unit refuse a beat, and
  // the check stops from that beat on because its count no longer holds.
  logic wdat_refused;
  logic wdat_refused_before;

  assign wdat_refused = wdat_fault || wdat_refused_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wdat_refused_before <= 1'b0;
    end else if (wdat_fault) begin
      wdat_refused_before <= 1'b1;
    end
  end

  write_credits_unused :
  assert property (@(posedge clk) disable iff (!rst_n || wdat_refused)
      wdat_given >= int'(wdat_valid) + int'(wdat_credit_seen[0]) + int'(wdat_credit_seen[1]))
  else $error("%m: %0d write-data credits out, used too early", wdat_given);

  wait_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(wait_held) <= int'(HOST_REQ_CREDITS)
      && wait_write_word == SLOT_W'(int'(wait_read_word) + int'(wait_held)))
  else $error("%m: wait queue pointers and count disagree");

  stored_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wdat_stored) == $countones(stored))
  else $error("%m: %0d beats counted, %0d writes with data", wdat_stored, $countones(stored));

  for (genvar word = 0; word < HOST_REQ_CREDITS; word++) begin : g_wait_word
    logic live;
    logic [SLOT_W-1:0] entry;

    assign live  = (SLOT_W + 1)'(SLOT_W'(word - int'(wait_read_word))) < wait_held;
    assign entry = wait_storage[word];

    wait_word_names_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        live |-> waiting[entry] && wait_word[entry] == SLOT_W'(word))
    else $error("%m: wait queue word %0d names entry %0d", word, entry);
  end

endmodule

bind akm_host_req_in akm_host_credit_rx_sva #(
    .GRANT_SLOTS  (GRANT_SLOTS),
    .WDATA_COUNT_W(WDATA_COUNT_W),
    .SLOT_W       (SLOT_W)
) u_akm_host_credit_rx_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_credit(req_credit),
    .req_opcode_known(req_opcode_known),
    .req_accept(req_accept),
    .slot_valid(slot_valid),
    .free_slot(free_slot),
    .answer_sent(answer_sent),
    .wdat_valid(wdat_valid),
    .wdat_credit(wdat_credit),
    .wdat_has_credit(wdat_has_credit),
    .wdat_stored(wdat_stored),
    .wdat_fault(wdat_fault),
    .req_bank(req_bank),
    .slot_write(slot_write),
    .slot_has_data(slot_has_data),
    .wdat_credit_seen(wdat_credit_seen),
    .wait_push(wait_push),
    .wait_write_word(u_wait_queue.write_pointer),
    .wait_read_word(u_wait_queue.read_pointer),
    .wait_held(u_wait_queue.count),
    .wait_storage(u_wait_queue.storage)
);
