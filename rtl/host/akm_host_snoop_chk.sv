// Checker bound to akm_host_snoop: credits and the snoop tracker.
module akm_host_snoop_chk
  import akm_pkg::*;
#(
    parameter int unsigned SNOOP_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic send,
    input logic [HOST_CREDIT_W-1:0] snp_credits,
    input logic free_found,
    input logic [SNOOP_SLOTS-1:0] entry_valid,
    input logic [SNOOP_SLOTS-1:0] entry_done,
    input logic [SNOOP_SLOTS-1:0] entry_rsp,
    input logic [SNOOP_SLOTS-1:0] entry_dirty,
    input logic [SNOOP_SLOTS-1:0] entry_data,
    input logic [LINE_ADDR_W-1:0] entry_line[SNOOP_SLOTS],
    input logic [SNOOP_SLOTS-1:0] rsp_match,
    input logic [SNOOP_SLOTS-1:0] sdat_match,
    input logic done_valid,
    input logic done_taken,
    input logic rsp_completes,
    input logic sdat_completes,
    input logic [1:0] finished_push_ready,
    input logic [$clog2(SNOOP_SLOTS):0] finished_count[2],
    input logic stage_valid
);

  finished_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rsp_completes && !finished_push_ready[0]) && !(sdat_completes && !finished_push_ready[1]))
  else $error("%m: finished queue refused an entry");

  // Every finished entry is queued or in the delivery stage
  finished_entries_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(finished_count[0]) + int'(finished_count[1]) + int'(stage_valid)
      == $countones(
      entry_done
  ))
  else $error("%m: finished entries and queues disagree");

  send_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> snp_credits != '0 && free_found)
  else $error("%m: snoop sent without a credit or tracker entry");

  // A finished entry has its response, and its data when the response was dirty
  done_is_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_done & ~(entry_valid & entry_rsp & (~entry_dirty | entry_data))) == '0)
  else $error("%m: entry finished without its response or data");

  rsp_single_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_match))
  else $error("%m: response matches %b", rsp_match);

  sdat_single_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sdat_match))
  else $error("%m: snoop data matches %b", sdat_match);

  taken_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) done_taken |-> done_valid)
  else $error("%m: snoop result delivered from an empty stage");

  // At most one outstanding snoop per line on this port
  for (genvar i = 0; i < SNOOP_SLOTS; i++) begin : g_i
    for (genvar j = i + 1; j < SNOOP_SLOTS; j++) begin : g_j
      one_snoop_per_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(entry_valid[i] && entry_valid[j] && entry_line[i] == entry_line[j]))
      else $error("%m: two snoops outstanding for line %h", entry_line[i]);
    end
  end

endmodule

bind akm_host_snoop akm_host_snoop_chk #(
    .SNOOP_SLOTS(SNOOP_SLOTS)
) u_akm_host_snoop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .send(send),
    .snp_credits(snp_credits),
    .free_found(free_found),
    .entry_valid(entry_valid),
    .entry_done(entry_done),
    .entry_rsp(entry_rsp),
    .entry_dirty(entry_dirty),
    .entry_data(entry_data),
    .entry_line(entry_line),
    .rsp_match(rsp_match),
    .sdat_match(sdat_match),
    .done_valid(done_valid),
    .done_taken(done_taken),
    .rsp_completes(rsp_completes),
    .sdat_completes(sdat_completes),
    .finished_push_ready(finished_push_ready),
    .finished_count(finished_count),
    .stage_valid(stage_valid)
);
