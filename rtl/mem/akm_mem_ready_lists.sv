// Per-source lists of answered IDs for one channel of a memory port.
// Each list is threaded through a link RAM indexed by ID, so all lists
// together need no more room than the ID pool. A list keeps its first two IDs
// in flops, so a pop needs no RAM read in its own cycle. The link behind the
// second ID is read at the pop and lands as the new second one cycle later.
// A list takes one push and one pop per cycle, and only one list pops.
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
  logic [ID_W-1:0] second[LISTS];
  logic [ID_W-1:0] second_now[LISTS];
  logic [ID_W-1:0] tail[LISTS];
  logic [COUNT_W-1:0] count[LISTS];
  logic [LISTS-1:0] fetched;
  logic [LISTS-1:0] push_here;
  logic [LISTS-1:0] pop_here;
  logic link_write;
  logic link_read;
  logic [ID_W-1:0] link_read_id;
  logic [ID_W-1:0] link_out;

  assign pop_id = head[pop_list];

  // A list whose link was read last cycle finds its second ID on the RAM output
  always_comb begin
    for (int unsigned l = 0; l < LISTS; l++) begin
      nonempty[l]   = (count[l] != '0);
      push_here[l]  = push_valid && (push_list == LIST_W'(l));
      pop_here[l]   = pop_valid && (pop_list == LIST_W'(l));
      second_now[l] = fetched[l] ? link_out : second[l];
    end
  end

  // Links, written behind every live tail so that each ID in a list links to
  // the next. A pop from a list of three or more reads the link of its second
  // ID, which is never the tail being written.
  assign link_write   = push_valid && (count[push_list] != '0);
  assign link_read    = pop_valid && (count[pop_list] > COUNT_W'(2));
  assign link_read_id = second_now[pop_list];

  akm_ram_1r1w #(
      .WIDTH(ID_W),
      .DEPTH(ENTRIES),
      .FORCE_MACRO(1'b1)
  ) u_links (
      .clk(clk),
      .we(link_write),
      .waddr(tail[push_list]),
      .wdata(push_id),
      .re(link_read),
      .raddr(link_read_id),
      .rdata(link_out)
  );

  // Heads, second IDs, tails and lengths
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetched <= '0;
      for (int unsigned l = 0; l < LISTS; l++) begin
        head[l]  <= '0;
        tail[l]  <= '0;
        count[l] <= '0;
      end
    end else begin
      for (int unsigned l = 0; l < LISTS; l++) begin
        fetched[l] <= pop_here[l] && (count[l] > COUNT_W'(2));

        if (pop_here[l]) begin
          head[l] <= second_now[l];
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

  // The second ID is data: it is read only while the list holds two or more
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < LISTS; l++) begin
      if (fetched[l]) begin
        second[l] <= link_out;
      end
      if (push_here[l] && (count[l] == COUNT_W'(1) || (count[l] == COUNT_W'(2) && pop_here[l])))
      begin
        second[l] <= push_id;
      end
    end
  end

endmodule
