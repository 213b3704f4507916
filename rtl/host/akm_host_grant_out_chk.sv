// Checker bound to akm_host_grant_out: credits and the GoAck tracker.
module akm_host_grant_out_chk
  import akm_pkg::*;
#(
    parameter int unsigned GO_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic send,
    input logic send_go,
    input logic [HOST_CREDIT_W-1:0] rsp_credits,
    input logic [HOST_CREDIT_W-1:0] dat_credits,
    input logic go_free_found,
    input logic [GO_SLOTS-1:0] go_valid,
    input logic [GO_SLOTS-1:0] go_acked,
    input logic [LINE_ADDR_W-1:0] go_line[GO_SLOTS],
    input logic [GO_SLOTS-1:0] go_match,
    input logic ack_valid,
    input logic ack_taken,
    input logic goack_hit,
    input logic ack_push_ready,
    input logic [$clog2(GO_SLOTS):0] ack_count
);

  ack_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n) goack_hit |-> ack_push_ready)
  else $error("%m: GoAck queue refused a GoAck");

  ack_queue_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ack_count) == $countones(go_acked))
  else $error("%m: %0d GoAcks queued, %0d entries acked", ack_count, $countones(go_acked));

  send_has_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> rsp_credits != '0)
  else $error("%m: grant sent without a tx_rsp credit");

  go_has_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) send_go |-> dat_credits != '0 && go_free_found)
  else $error("%m: GO sent without a tx_dat credit or tracker entry");

  acked_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (go_acked & ~go_valid) == '0)
  else $error("%m: GoAck recorded on a free entry");

  goack_single_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(go_match))
  else $error("%m: GoAck matches %b", go_match);

  taken_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ack_taken |-> ack_valid)
  else $error("%m: GoAck delivered from an empty queue");

  // At most one GO per line waits for its GoAck
  for (genvar i = 0; i < GO_SLOTS; i++) begin : g_i
    for (genvar j = i + 1; j < GO_SLOTS; j++) begin : g_j
      one_go_per_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(go_valid[i] && go_valid[j] && go_line[i] == go_line[j]))
      else $error("%m: two GOs outstanding for line %h", go_line[i]);
    end
  end

endmodule

bind akm_host_grant_out akm_host_grant_out_chk #(
    .GO_SLOTS(GO_SLOTS)
) u_akm_host_grant_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .send(send),
    .send_go(send_go),
    .rsp_credits(rsp_credits),
    .dat_credits(dat_credits),
    .go_free_found(go_free_found),
    .go_valid(go_valid),
    .go_acked(go_acked),
    .go_line(go_line),
    .go_match(go_match),
    .ack_valid(ack_valid),
    .ack_taken(ack_taken),
    .goack_hit(goack_hit),
    .ack_push_ready(ack_push_ready),
    .ack_count(ack_count)
);
