// Host agent's fault reports, up to one per input per cycle, sent to control
// one per cycle. When the queue drops a report we send control a report of
// type NONE, which control counts as an overflow, ahead of the next entry.
module akm_host_fault_queue
  import akm_pkg::*;
#(
    parameter int unsigned INPUTS = 8,
    parameter int unsigned DEPTH  = 4
) (
    input logic clk,
    input logic rst_n,

    input logic       [INPUTS-1:0] report_valid,
    input akm_fault_t [INPUTS-1:0] report,

    output logic       fault_valid,
    output akm_fault_t fault
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic head_valid;
  akm_fault_t head;
  logic [COUNT_W-1:0] count;
  logic overflow;
  logic dropped;
  logic pop;
  akm_fault_t overflow_report;

  // The head leaves in every cycle without an overflow report
  assign pop = head_valid && !dropped;

  akm_fault_queue #(
      .WIDTH($bits(akm_fault_t)),
      .INPUTS(INPUTS),
      .DEPTH(DEPTH),
      .POP_FREES_NOW(1'b1)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .report_valid(report_valid),
      .report(report),
      .pop(pop),
      .head_valid(head_valid),
      .head(head),
      .count(count),
      .overflow(overflow)
  );

  always_comb begin
    overflow_report = '0;
    overflow_report.kind = FLT_NONE;
    overflow_report.source = FSRC_HOST;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped <= 1'b0;
      fault_valid <= 1'b0;
      fault <= '0;
    end else begin
      dropped <= overflow;
      fault_valid <= dropped || head_valid;
      if (dropped) begin
        fault <= overflow_report;
      end else if (head_valid) begin
        fault <= head;
      end
    end
  end

endmodule
