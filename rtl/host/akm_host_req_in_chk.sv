// Checker bound to akm_host_req_in: buffer and credit accounting.
module akm_host_req_in_chk
  import akm_pkg::*;
#(
    parameter int unsigned GRANT_SLOTS   = 32,
    parameter int unsigned REQ_COUNT_W   = 5,
    parameter int unsigned WDATA_COUNT_W = 5,
    parameter int unsigned SLOT_COUNT_W  = 6
) (
    input logic clk,
    input logic rst_n,
    input logic [HOST_REQ_CREDITS-1:0] slot_valid,
    input logic [REQ_COUNT_W-1:0] req_credits_held,
    input logic [REQ_COUNT_W-1:0] slots_used,
    input logic [SLOT_COUNT_W-1:0] answers_reserved,
    input logic [WDATA_COUNT_W-1:0] wdat_credits_held,
    input logic [WDATA_COUNT_W-1:0] wdat_stored,
    input logic req_accept,
    input logic wdat_accept,
    input logic issue,
    input logic issue_write,
    input logic answer_sent,
    input logic [NUM_BANKS-1:0] out_valid,
    input logic [NUM_BANKS-1:0] out_pop,
    input logic [HOST_REQ_CREDITS-1:0] slot_write,
    input logic [HOST_REQ_CREDITS-1:0] slot_has_data,
    input logic [NUM_BANKS-1:0] queue_push,
    input logic [NUM_BANKS-1:0] queue_push_ready,
    input logic [REQ_COUNT_W-1:0] queue_count[NUM_BANKS],
    input logic wait_push,
    input logic wait_push_ready,
    input logic [REQ_COUNT_W-1:0] wait_count,
    input logic [NUM_BANKS-1:0] out_push,
    input logic [NUM_BANKS-1:0] out_push_ready
);

  int queued_total;

  always_comb begin
    queued_total = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      queued_total += int'(queue_count[b]);
    end
  end

  // The queues are sized so that a push is never refused
  queue_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_push & ~queue_push_ready) == '0)
  else $error("%m: bank queue refused a request");

  wait_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n) wait_push |-> wait_push_ready)
  else $error("%m: write wait queue refused a request");

  out_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (out_push & ~out_push_ready) == '0)
  else $error("%m: output queue refused a request");

  // Every buffered request sits in exactly one bank queue, and every write
  // without data in the wait queue
  queues_hold_every_entry :
  assert property (@(posedge clk) disable iff (!rst_n) queued_total == int'(slots_used))
  else $error("%m: %0d requests queued, %0d entries used", queued_total, slots_used);

  wait_queue_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wait_count) == $countones(
      slot_valid & slot_write & ~slot_has_data
  ))
  else $error("%m: %0d writes waiting in the queue", wait_count);

  // Occupancy never passes what the credits promise
  req_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(req_credits_held) + int'(slots_used) <= int'(HOST_REQ_CREDITS))
  else $error("%m: %0d credits out with %0d entries used", req_credits_held, slots_used);

  answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(req_credits_held) + int'(answers_reserved) <= int'(GRANT_SLOTS))
  else $error("%m: %0d credits out with %0d answers reserved", req_credits_held, answers_reserved);

  wdat_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(wdat_credits_held) + int'(wdat_stored) <= int'(HOST_WDATA_CREDITS))
  else
    $error("%m: %0d write-data credits out with %0d beats stored", wdat_credits_held, wdat_stored);

  slots_match_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(slot_valid) == int'(slots_used))
  else $error("%m: %0d entries valid, count says %0d", $countones(slot_valid), slots_used);

  // No counter steps below zero
  accept_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) req_accept |-> slot_valid != '1)
  else $error("%m: request accepted with the buffer full");

  issue_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> slots_used != '0)
  else $error("%m: issue from an empty buffer");

  answer_was_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) answer_sent |-> answers_reserved != '0)
  else $error("%m: answer sent with nothing reserved");

  write_issue_has_data :
  assert property (@(posedge clk) disable iff (!rst_n) issue && issue_write |-> wdat_stored != '0)
  else $error("%m: write issued with no data stored");

  wdat_accept_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      wdat_accept |-> int'(wdat_stored) < int'(HOST_WDATA_CREDITS))
  else $error("%m: write data stored past the buffer");

  pop_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (out_pop & ~out_valid) == '0)
  else $error("%m: pop of an empty output queue");

endmodule

bind akm_host_req_in akm_host_req_in_chk #(
    .GRANT_SLOTS  (GRANT_SLOTS),
    .REQ_COUNT_W  (REQ_COUNT_W),
    .WDATA_COUNT_W(WDATA_COUNT_W),
    .SLOT_COUNT_W (SLOT_COUNT_W)
) u_akm_host_req_in_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_valid(slot_valid),
    .req_credits_held(req_credits_held),
    .slots_used(slots_used),
    .answers_reserved(answers_reserved),
    .wdat_credits_held(wdat_credits_held),
    .wdat_stored(wdat_stored),
    .req_accept(req_accept),
    .wdat_accept(wdat_accept),
    .issue(issue),
    .issue_write(issue_write),
    .answer_sent(answer_sent),
    .out_valid(out_valid),
    .out_pop(out_pop),
    .slot_write(slot_write),
    .slot_has_data(slot_has_data),
    .queue_push(queue_push),
    .queue_push_ready(queue_push_ready),
    .queue_count(queue_count),
    .wait_push(wait_push),
    .wait_push_ready(wait_push_ready),
    .wait_count(wait_count),
    .out_push(out_push),
    .out_push_ready(out_push_ready)
);
