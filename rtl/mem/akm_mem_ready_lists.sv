// Per-source lists of answered IDs for one channel of a memory port.
// Each list is threaded through a next-ID array indexed by ID, so all lists
// together need no more room than the ID pool. A list takes one push and one
// pop per cycle, and an ID sits in at most one list at a time.
module akm_mem_ready_lists #(
    parameter int unsigned LISTS = 7,
    parameter int unsigned ENTRIES = 128,
    localparam int unsigned LIST_W = $clog2(LISTS),
    localparam int unsigned ID_W = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push_valid,
    input  logic [LIST_W-1:0] push_list,
    input  logic [  ID_W-1:0] push_id,
    input  logic              pop_valid,
    input  logic [LIST_W-1:0] pop_list,
    output logic [  ID_W-1:0] pop_id,
    output logic [ LISTS-1:0] nonempty
);

  logic [ID_W-1:0] head[LISTS];
  logic [ID_W-1:0] tail[LISTS];
  logic [COUNT_W-1:0] count[LISTS];
  logic [ID_W-1:0] next_id[ENTRIES];
  logic [LISTS-1:0] push_here;
  logic [LISTS-1:0] pop_here;
  logic [ID_W-1:0] pop_next;

  // One list pops per cycle, so one read of the links serves every head
  assign pop_id   = head[pop_list];
  assign pop_next = next_id[pop_id];

  always_comb begin
    for (int unsigned l = 0; l < LISTS; l++) begin
      nonempty[l]  = (count[l] != '0);
      push_here[l] = push_valid && (push_list == LIST_W'(l));
      pop_here[l]  = pop_valid && (pop_list == LIST_W'(l));
    end
  end

  // Heads, tails and lengths
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned l = 0; l < LISTS; l++) begin
        head[l]  <= '0;
        tail[l]  <= '0;
        count[l] <= '0;
      end
    end else begin
      for (int unsigned l = 0; l < LISTS; l++) begin
        if (pop_here[l]) begin
          head[l] <= pop_next;
        end

        // A push into a list that is or becomes empty starts it afresh
        if (push_here[l]) begin
          if (count[l] == '0 || (count[l] == COUNT_W'(1) && pop_here[l])) begin
            head[l] <= push_id;
          end
          tail[l] <= push_id;
        end

        if (push_here[l] && !pop_here[l]) begin
          count[l] <= count[l] + 1'b1;
        end else if (pop_here[l] && !push_here[l]) begin
          count[l] <= count[l] - 1'b1;
        end
      end
    end
  end

  // Links, written only behind a live tail: a stale tail of an empty list may
  // already belong to another list
  always_ff @(posedge clk) begin
    if (push_valid && count[push_list] != '0) begin
      next_id[tail[push_list]] <= push_id;
    end
  end

endmodule
