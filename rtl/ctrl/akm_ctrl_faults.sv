// Fault queue: 16 entries in arrival order, taking every source's fault in
// the cycle it is reported. Faults of one cycle enter in source order, and
// those that find no free entry are dropped and raise overflow. A pop frees
// its entry for the next cycle, not the current one.
module akm_ctrl_faults
  import akm_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(FAULT_DEPTH + 1)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic       [NUM_FAULT_SOURCES-1:0] fault_valid,
    input  akm_fault_t                         fault_in   [NUM_FAULT_SOURCES],
    input  logic                               pop,
    output logic                               head_valid,
    output akm_fault_t                         head,
    output logic       [          COUNT_W-1:0] count,
    output logic                               overflow
);

  localparam int unsigned POINTER_W = $clog2(FAULT_DEPTH);
  localparam int unsigned RANK_W = $clog2(NUM_FAULT_SOURCES + 1);

  akm_fault_t entries[FAULT_DEPTH];
  logic [POINTER_W-1:0] head_pointer;
  logic [POINTER_W-1:0] tail_pointer;
  logic [COUNT_W-1:0] free_entries;
  logic [RANK_W-1:0] rank[NUM_FAULT_SOURCES];
  logic [NUM_FAULT_SOURCES-1:0] accepted;
  logic [RANK_W-1:0] accepted_count;
  logic pop_fire;

  assign head_valid = (count != '0);
  assign head = entries[head_pointer];
  assign pop_fire = pop && head_valid;
  assign free_entries = COUNT_W'(FAULT_DEPTH) - count;

  // Place of each fault among this cycle's faults
  always_comb begin
    for (int unsigned i = 0; i < NUM_FAULT_SOURCES; i++) begin
      rank[i] = '0;
      for (int unsigned j = 0; j < i; j++) begin
        rank[i] = rank[i] + RANK_W'(fault_valid[j]);
      end
      accepted[i] = fault_valid[i] && (COUNT_W'(rank[i]) < free_entries);
    end
    accepted_count = '0;
    for (int unsigned i = 0; i < NUM_FAULT_SOURCES; i++) begin
      accepted_count = accepted_count + RANK_W'(accepted[i]);
    end
  end

  assign overflow = (fault_valid & ~accepted) != '0;

  // Pointers and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_pointer <= '0;
      tail_pointer <= '0;
      count <= '0;
    end else begin
      tail_pointer <= tail_pointer + POINTER_W'(accepted_count);
      if (pop_fire) begin
        head_pointer <= head_pointer + 1'b1;
      end
      count <= count + COUNT_W'(accepted_count) - COUNT_W'(pop_fire);
    end
  end

  // Entries
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NUM_FAULT_SOURCES; i++) begin
      if (accepted[i]) begin
        entries[tail_pointer+POINTER_W'(rank[i])] <= fault_in[i];
      end
    end
  end

endmodule
