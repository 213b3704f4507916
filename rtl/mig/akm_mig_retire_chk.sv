// Checker bound to the migration engine's commit and drop ports
module akm_mig_retire_chk
  import akm_pkg::*;
  import akm_mig_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic [   MIG_SLOTS-1:0][PAGE_W-1:0] all_page,
    input logic [   MIG_SLOTS-1:0]             commit_req,
    input logic [   MIG_SLOTS-1:0]             commit_grant,
    input logic [   MIG_SLOTS-1:0]             shoot_req,
    input logic [   MIG_SLOTS-1:0]             shoot_grant,
    input logic                                table_read_busy,
    input logic [TABLE_LINE_W-1:0]             table_read_line,
    input logic                                table_read_start,
    input logic [TABLE_LINE_W-1:0]             table_start_line,
    input logic [         OPS-1:0]             drop_req,
    input logic [         OPS-1:0]             drop_grant,
    input logic [   MIG_SLOTS-1:0]             fault_req,
    input logic [   MIG_SLOTS-1:0]             fault_grant,
    input logic [         OPS-1:0]             free_req,
    input logic [         OPS-1:0]             free_grant
);

  // Grants go to requesters, one per port and cycle
  grants_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((commit_grant & ~commit_req) == '0) && ((shoot_grant & ~shoot_req) == '0) &&
      ((drop_grant & ~drop_req) == '0) && ((fault_grant & ~fault_req) == '0) &&
      ((free_grant & ~free_req) == '0))
  else $error("%m: grant without a request");

  grants_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      commit_grant
  ) && $onehot0(
      shoot_grant
  ) && $onehot0(
      drop_grant
  ) && $onehot0(
      fault_grant
  ) && $onehot0(
      free_grant
  ))
  else $error("%m: two grants on one port");

  for (genvar index = 0; index < MIG_SLOTS; index++) begin : g_slot
    logic [TABLE_LINE_W-1:0] line;
    assign line = table_line_of(all_page[index]);

    // A commit is never granted beside a table read of its line
    commit_apart_from_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_grant[index] |-> !(table_read_busy && (table_read_line == line)) &&
        !(table_read_start && (table_start_line == line)))
    else $error("%m: commit of slot %0d granted beside a table read of its line", index);

    // A waiting commit keeps new table reads of its line out
    commit_first :
    assert property (@(posedge clk) disable iff (!rst_n) commit_req[index] && $past(
        commit_req[index]
    ) && table_read_start |-> table_start_line != line)
    else $error("%m: table read of line %h started while slot %0d waits to commit", line, index);
  end

endmodule

bind akm_mig_retire akm_mig_retire_chk u_akm_mig_retire_chk (
    .clk(clk),
    .rst_n(rst_n),
    .all_page(all_page),
    .commit_req(commit_req),
    .commit_grant(commit_grant),
    .shoot_req(shoot_req),
    .shoot_grant(shoot_grant),
    .table_read_busy(table_read_busy),
    .table_read_line(table_read_line),
    .table_read_start(table_read_start),
    .table_start_line(table_start_line),
    .drop_req(drop_req),
    .drop_grant(drop_grant),
    .fault_req(fault_req),
    .fault_grant(fault_grant),
    .free_req(free_req),
    .free_grant(free_grant)
);
