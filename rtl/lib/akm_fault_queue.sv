// Fault report queue that takes a report from every input in one cycle.
// Reports of one cycle enter in input order behind the entries held, and
// those that find no free entry are dropped and raise overflow. With
// POP_FREES_NOW a pop makes its entry free for reports of the same cycle,
// otherwise from the next cycle on.
module akm_fault_queue #(
    parameter  int unsigned WIDTH         = 64,
    parameter  int unsigned INPUTS        = 16,
    parameter  int unsigned DEPTH         = 16,
    parameter  bit          POP_FREES_NOW = 1'b0,
    localparam int unsigned COUNT_W       = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [INPUTS-1:0]            report_valid,
    input logic [INPUTS-1:0][WIDTH-1:0] report,

    input  logic               pop,
    output logic               head_valid,
    output logic [  WIDTH-1:0] head,
    output logic [COUNT_W-1:0] count,
    output logic               overflow
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned RANK_W = $clog2(INPUTS + 1);
  localparam int unsigned SUM_W = $clog2(DEPTH + INPUTS + 1);

  logic [WIDTH-1:0] entry[DEPTH];
  logic [INDEX_W-1:0] head_index;
  logic [INDEX_W-1:0] tail_index;
  logic pop_fire;
  logic [COUNT_W-1:0] free_count;
  logic [RANK_W-1:0] rank[INPUTS];
  logic [INDEX_W-1:0] slot[INPUTS];
  logic [INPUTS-1:0] taken;
  logic [RANK_W-1:0] taken_count;

  // Offsets stay below twice the depth for every report that is taken, so
  // one subtraction wraps them
  function automatic logic [INDEX_W-1:0] wrap_index(input logic [INDEX_W-1:0] base,
                                                    input logic [RANK_W-1:0] offset);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(base) + SUM_W'(offset);
    if (sum >= SUM_W'(DEPTH)) begin
      sum = sum - SUM_W'(DEPTH);
    end
    return INDEX_W'(sum);
  endfunction

  assign head_valid = (count != '0);
  assign head = entry[head_index];
  assign pop_fire = pop && head_valid;
  assign free_count = COUNT_W'(DEPTH) - count + COUNT_W'(POP_FREES_NOW && pop_fire);

  // Place of each report among this cycle's reports
  always_comb begin
    for (int i = 0; i < INPUTS; i++) begin
      rank[i] = '0;
      for (int j = 0; j < i; j++) begin
        rank[i] = rank[i] + RANK_W'(report_valid[j]);
      end
      taken[i] = report_valid[i] && (SUM_W'(rank[i]) < SUM_W'(free_count));
      slot[i]  = wrap_index(tail_index, rank[i]);
    end
    taken_count = '0;
    for (int i = 0; i < INPUTS; i++) begin
      taken_count = taken_count + RANK_W'(taken[i]);
    end
  end

  assign overflow = (report_valid & ~taken) != '0;

  // Pointers and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_index <= '0;
      tail_index <= '0;
      count <= '0;
    end else begin
      tail_index <= wrap_index(tail_index, taken_count);
      if (pop_fire) begin
        head_index <= (head_index == INDEX_W'(DEPTH - 1)) ? '0 : head_index + 1'b1;
      end
      count <= count + COUNT_W'(taken_count) - COUNT_W'(pop_fire);
    end
  end

  // Entries
  always_ff @(posedge clk) begin
    for (int i = 0; i < INPUTS; i++) begin
      if (taken[i]) begin
        entry[slot[i]] <= report[i];
      end
    end
  end

endmodule
