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
    input logic [   WDATA_COUNT_W-1:0] wdat_stored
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
    .wdat_stored(wdat_stored)
);
