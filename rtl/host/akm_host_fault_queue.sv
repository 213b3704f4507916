// Small fault queue that takes several reports per cycle and sends one per cycle.
// Reports are taken in input order while there is room, and the rest of the
// cycle's reports are dropped. The head goes out on the next cycle; control
// always takes it.
module akm_host_fault_queue
  import akm_pkg::*;
#(
    parameter  int unsigned INPUTS  = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic       [INPUTS-1:0] report_valid,
    input akm_fault_t [INPUTS-1:0] report,

    output logic       fault_valid,
    output akm_fault_t fault
);

  localparam int unsigned SUM_W = $clog2(DEPTH + INPUTS + 1);

  akm_fault_t entry[DEPTH];
  logic [INDEX_W-1:0] head;
  logic [COUNT_W-1:0] count;
  logic pop;
  logic [SUM_W-1:0] position[INPUTS];
  logic [INDEX_W-1:0] slot[INPUTS];
  logic [INPUTS-1:0] taken;
  logic [COUNT_W-1:0] taken_count;
  logic [INDEX_W-1:0] next_head;

  assign pop = (count != '0);

  // Offsets count from the head after this cycle's pop and stay below twice
  // the depth, so one subtraction wraps them
  function automatic logic [INDEX_W-1:0] wrap_index(input logic [SUM_W-1:0] offset,
                                                    input logic [INDEX_W-1:0] base);
    logic [SUM_W:0] sum;
    sum = (SUM_W + 1)'(base) + (SUM_W + 1)'(offset);
    if (sum >= (SUM_W + 1)'(DEPTH)) begin
      sum = sum - (SUM_W + 1)'(DEPTH);
    end
    return INDEX_W'(sum);
  endfunction

  // Each report lands behind the entries left after this cycle's pop and the
  // reports ahead of it
  always_comb begin
    logic [SUM_W-1:0] next_position;
    next_position = SUM_W'(count) - SUM_W'(pop);
    taken_count   = '0;
    for (int i = 0; i < INPUTS; i++) begin
      position[i] = next_position;
      slot[i] = wrap_index(position[i], next_head);
      taken[i] = report_valid[i] && (next_position < SUM_W'(DEPTH));
      if (report_valid[i]) begin
        next_position = next_position + 1'b1;
      end
      if (taken[i]) begin
        taken_count = taken_count + 1'b1;
      end
    end
  end

  assign next_head = (pop && (head == INDEX_W'(DEPTH - 1))) ? '0 : head + INDEX_W'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      count <= '0;
      fault_valid <= 1'b0;
      fault <= '0;
    end else begin
      fault_valid <= pop;
      if (pop) begin
        fault <= entry[head];
        head  <= next_head;
      end
      count <= count - COUNT_W'(pop) + taken_count;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < INPUTS; i++) begin
      if (taken[i]) begin
        entry[slot[i]] <= report[i];
      end
    end
  end

endmodule
