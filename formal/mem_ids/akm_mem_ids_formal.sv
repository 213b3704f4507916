// Formal harness for the ID path of a memory port channel.
// The pool and the ready lists are wired as in akm_mem_port: an ID taken from
// the pool goes to memory, comes back in any order, waits in the ready list of
// the source that owns it, and returns to the pool when that source takes it.
// Memory is free to answer any ID it holds, once. With POOL_ONLY the lists
// are left out, and a release may name any answered ID in use.
module akm_mem_ids_formal #(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned LISTS = 3,
    parameter bit POOL_ONLY = 1'b0,
    localparam int unsigned ID_W = $clog2(ENTRIES),
    localparam int unsigned LIST_W = $clog2(LISTS)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              take_request,
    input logic [LIST_W-1:0] take_list,
    input logic              answer_valid,
    input logic [  ID_W-1:0] answer_id,
    input logic              pop_request,
    input logic [LIST_W-1:0] pop_list,
    input logic [  ID_W-1:0] tracked_id,
    input logic [  ID_W-1:0] free_release_id
);

  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam bit HAS_LISTS = !POOL_ONLY;

  logic available;
  logic take;
  logic [ID_W-1:0] id;
  logic release_valid;
  logic [ID_W-1:0] release_id;
  logic [ID_W-1:0] pop_id;
  logic [LISTS-1:0] nonempty;
  logic [LIST_W-1:0] answer_list;

  assign take = take_request && available;

  akm_mem_id_pool #(
      .ENTRIES(ENTRIES)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .available(available),
      .take(take),
      .id(id),
      .release_valid(release_valid),
      .release_id(release_id)
  );

  if (HAS_LISTS) begin : g_lists
    akm_mem_ready_lists #(
        .LISTS  (LISTS),
        .ENTRIES(ENTRIES)
    ) u_lists (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(answer_valid),
        .push_list(answer_list),
        .push_id(answer_id),
        .pop_valid(pop_request),
        .pop_list(pop_list),
        .pop_id(pop_id),
        .nonempty(nonempty)
    );

    assign release_valid = pop_request;
    assign release_id = pop_id;
  end else begin : g_free_release
    // Any answered ID in use, as the lists guarantee (release_outstanding_id)
    assign release_valid = pop_request;
    assign release_id = free_release_id;
    assign pop_id = free_release_id;
    assign nonempty = '1;
  end

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Where every ID is: taken, at memory, answered
  logic [ENTRIES-1:0] in_use;
  logic [ENTRIES-1:0] at_memory;
  logic [ENTRIES-1:0] answered;
  logic [ENTRIES-1:0][LIST_W-1:0] owner;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use <= '0;
      at_memory <= '0;
      answered <= '0;
    end else begin
      if (release_valid) begin
        in_use[release_id]   <= 1'b0;
        answered[release_id] <= 1'b0;
      end
      if (answer_valid) begin
        at_memory[answer_id] <= 1'b0;
        answered[answer_id]  <= 1'b1;
      end
      if (take) begin
        in_use[id] <= 1'b1;
        at_memory[id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      owner[id] <= take_list;
    end
  end

  assign answer_list = owner[answer_id];

  // Sources and memory
  always_comb begin
    assume (32'(take_list) < LISTS);
    assume (32'(pop_list) < LISTS);
    if (rst_n) begin
      assume (!answer_valid || at_memory[answer_id]);
      assume (!pop_request || nonempty[pop_list]);
    end
  end

  // What the lists guarantee, where they are left out
  always_comb begin
    if (rst_n && !HAS_LISTS) begin
      release_outstanding_id_given :
      assume (!release_valid || (in_use[release_id] && answered[release_id]));
    end
  end

  // Tracked ID
  // Any ID can be the tracked one. We count the answers ahead of it in its
  // list, and it must leave exactly when that count runs out.
  logic [ID_W-1:0] tracked_id_held;
  logic [LISTS-1:0][COUNT_W-1:0] list_count;
  logic tracked_listed;
  logic [LIST_W-1:0] tracked_list;
  logic [COUNT_W-1:0] ahead;
  logic tracked_pop;
  logic tracked_due;

  always_ff @(posedge clk) begin
    tracked_id_held <= tracked_id;
  end

  always_comb begin
    if (started) begin
      assume (tracked_id == tracked_id_held);
    end
  end

  assign tracked_pop = pop_request && tracked_listed && (pop_list == tracked_list);
  assign tracked_due = tracked_pop && (ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LISTS; l++) begin
        list_count[l] <= '0;
      end
      tracked_listed <= 1'b0;
      tracked_list <= '0;
      ahead <= '0;
    end else begin
      for (int l = 0; l < LISTS; l++) begin
        list_count[l] <= list_count[l]
            + COUNT_W'(answer_valid && (answer_list == LIST_W'(l)))
            - COUNT_W'(pop_request && (pop_list == LIST_W'(l)));
      end
      if (tracked_due) begin
        tracked_listed <= 1'b0;
      end else if (tracked_pop) begin
        ahead <= ahead - 1'b1;
      end
      if (answer_valid && (answer_id == tracked_id)) begin
        tracked_listed <= 1'b1;
        tracked_list <= answer_list;
        ahead <= list_count[answer_list] - COUNT_W'(pop_request && (pop_list == answer_list));
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      take_free_id : assert (!take || !in_use[id]);
      available_iff_free : assert (available == !(&in_use));
      if (HAS_LISTS) begin
        release_outstanding_id :
        assert (!release_valid || (in_use[release_id] && answered[release_id]));
        release_to_owner : assert (!release_valid || (owner[release_id] == pop_list));
        tracked_in_turn : assert (!pop_request || ((pop_id == tracked_id) == tracked_due));
      end
    end
  end

  if (HAS_LISTS) begin : g_list_checks
    for (genvar l = 0; l < LISTS; l++) begin : g_list
      always_comb begin
        if (rst_n) begin
          nonempty_matches : assert (nonempty[l] == (list_count[l] != '0));
        end
      end
    end
  end

  // Induction strengthening
  // Every ID not in use is either free in the pool's bitmap or on offer, and
  // never both. Every answered ID notes its place in its owner's list as a
  // sequence number, and each list counts the pops at its head. The head,
  // the second ID (in flops or on the RAM output) and the tail sit at their
  // places, every link points at the ID one place further on, no two IDs of a
  // list share a place, and each list count is the popcount of the answered
  // IDs of its owner. No helper follows a chain of links or counts IDs
  // against places.

  // Pool
  logic [ENTRIES-1:0] pool_free;
  logic offer_valid;
  logic [ID_W-1:0] offer_id;

  assign pool_free = u_pool.free;
  assign offer_valid = u_pool.offer_valid;
  assign offer_id = u_pool.offer_id;

  always_comb begin
    if (rst_n) begin
      offer_not_free : assert (!offer_valid || (!pool_free[offer_id] && !in_use[offer_id]));
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_pool_id
    always_comb begin
      if (rst_n) begin
        free_not_in_use : assert (!pool_free[i] || !in_use[i]);
        unused_in_pool :
        assert (in_use[i] || pool_free[i] || (offer_valid && (offer_id == ID_W'(i))));
      end
    end
  end

  // ID states
  always_comb begin
    if (rst_n) begin
      id_states : assert ((at_memory & answered) == '0 && in_use == (at_memory | answered));
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_owner
    always_comb begin
      if (rst_n) begin
        owner_in_range : assert (!in_use[i] || (32'(owner[i]) < LISTS));
      end
    end
  end

  // Lists
  if (HAS_LISTS) begin : g_list_helpers
    logic [ENTRIES-1:0][ID_W-1:0] next_link;
    logic [ENTRIES-1:0][COUNT_W-1:0] place;
    logic [LISTS-1:0][COUNT_W-1:0] head_place;
    logic [ID_W-1:0] dut_head[LISTS];
    logic [ID_W-1:0] dut_second[LISTS];
    logic [COUNT_W-1:0] dut_count[LISTS];
    logic [ID_W-1:0] dut_tail[LISTS];
    logic [LISTS-1:0] fetched;
    int unsigned owned_total[LISTS];

    assign fetched = g_lists.u_lists.fetched;

    for (genvar k = 0; k < ENTRIES; k++) begin : g_copy
      assign next_link[k] = g_lists.u_lists.u_links.g_behavioural.memory[k];
    end

    for (genvar l = 0; l < LISTS; l++) begin : g_dut_list
      assign dut_count[l]  = g_lists.u_lists.count[l];
      assign dut_head[l]   = g_lists.u_lists.head[l];
      assign dut_tail[l]   = g_lists.u_lists.tail[l];
      assign dut_second[l] = g_lists.u_lists.second_now[l];
    end

    // Places in the lists
    always_ff @(posedge clk) begin
      if (answer_valid) begin
        place[answer_id] <= head_place[answer_list] + list_count[answer_list];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int l = 0; l < LISTS; l++) begin
          head_place[l] <= '0;
        end
      end else if (pop_request) begin
        head_place[pop_list] <= head_place[pop_list] + 1'b1;
      end
    end

    always_comb begin
      for (int l = 0; l < LISTS; l++) begin
        owned_total[l] = 0;
        for (int i = 0; i < ENTRIES; i++) begin
          owned_total[l] += int'(answered[i] && (owner[i] == LIST_W'(l)));
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        one_fetch : assert ((fetched & (fetched - 1'b1)) == '0);
        tracked_listed_iff_answered : assert (tracked_listed == answered[tracked_id]);
        tracked_list_is_owner : assert (!tracked_listed || (tracked_list == owner[tracked_id]));
        tracked_ahead_in_range : assert (!tracked_listed || (ahead < list_count[tracked_list]));
        tracked_at_place :
        assert (!tracked_listed || (place[tracked_id] == head_place[tracked_list] + ahead));
      end
    end

    for (genvar i = 0; i < ENTRIES; i++) begin : g_id
      logic [LIST_W-1:0] list;
      logic [COUNT_W-1:0] offset;
      logic [ID_W-1:0] link;

      assign list   = owner[i];
      assign offset = place[i] - head_place[list];
      assign link   = next_link[i];

      always_comb begin
        if (rst_n) begin
          place_in_list : assert (!answered[i] || (offset < list_count[list]));
          link_to_next :
          assert (!answered[i] || (offset + 1'b1 >= list_count[list]) || (answered[link]
              && (owner[link] == list) && (place[link] == place[i] + 1'b1)));
        end
      end

      for (genvar j = i + 1; j < ENTRIES; j++) begin : g_other
        always_comb begin
          if (rst_n && answered[i] && answered[j] && (owner[i] == owner[j])) begin
            places_distinct : assert (place[i] != place[j]);
          end
        end
      end
    end

    for (genvar l = 0; l < LISTS; l++) begin : g_list_places
      logic [ID_W-1:0] head_id;
      logic [ID_W-1:0] second_id;
      logic [ID_W-1:0] tail_id;

      assign head_id   = dut_head[l];
      assign second_id = dut_second[l];
      assign tail_id   = dut_tail[l];

      always_comb begin
        if (rst_n) begin
          count_matches : assert (dut_count[l] == list_count[l]);
          count_is_owned : assert (32'(list_count[l]) == owned_total[l]);
          fetched_long : assert (!fetched[l] || (list_count[l] >= COUNT_W'(2)));
          head_at_place :
          assert (list_count[l] == '0 || (answered[head_id] && (owner[head_id] == LIST_W'(l))
              && (place[head_id] == head_place[l])));
          second_at_place :
          assert (list_count[l] < COUNT_W'(2) || (answered[second_id]
              && (owner[second_id] == LIST_W'(l)) && (place[second_id] == head_place[l] + 1'b1)));
          tail_at_place :
          assert (list_count[l] == '0 || (answered[tail_id] && (owner[tail_id] == LIST_W'(l))
              && (place[tail_id] == head_place[l] + list_count[l] - 1'b1)));
        end
      end
    end
  end

endmodule
