// Checker bound to every akm_mem_ready_lists: each list behaves as a FIFO.
module akm_mem_ready_lists_chk #(
    parameter int unsigned LISTS = 7,
    parameter int unsigned ENTRIES = 128,
    localparam int unsigned LIST_W = $clog2(LISTS),
    localparam int unsigned ID_W = $clog2(ENTRIES)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push_valid,
    input logic [LIST_W-1:0] push_list,
    input logic [  ID_W-1:0] push_id,
    input logic              pop_valid,
    input logic [LIST_W-1:0] pop_list,
    input logic [  ID_W-1:0] pop_id,
    input logic [ LISTS-1:0] nonempty,
    input logic [  ID_W-1:0] second_now   [LISTS],
    input logic              link_write,
    input logic [  ID_W-1:0] link_write_id,
    input logic              link_read,
    input logic [  ID_W-1:0] link_read_id,
    input logic [  ID_W-1:0] head         [LISTS],
    input logic [  ID_W-1:0] tail         [LISTS]
);

  logic [ID_W-1:0] model[LISTS][$];
  logic [ENTRIES-1:0] listed;
  logic [ID_W-1:0] model_head;
  logic [LISTS-1:0] model_nonempty;

  always_comb begin
    model_head = '0;
    if (int'(pop_list) < int'(LISTS) && model[pop_list].size() != 0) begin
      model_head = model[pop_list][0];
    end
    for (int l = 0; l < int'(LISTS); l++) begin
      model_nonempty[l] = (model[l].size() != 0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < int'(LISTS); l++) begin
        model[l].delete();
      end
      listed <= '0;
    end else begin
      if (pop_valid && int'(pop_list) < int'(LISTS) && model[pop_list].size() != 0) begin
        void'(model[pop_list].pop_front());
        listed[pop_id] <= 1'b0;
      end
      if (push_valid && int'(push_list) < int'(LISTS)) begin
        model[push_list].push_back(push_id);
        listed[push_id] <= 1'b1;
      end
    end
  end

  push_list_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> int'(push_list) < int'(LISTS))
  else $error("%m: push into list %0d", push_list);

  pop_from_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> int'(pop_list) < int'(LISTS) && nonempty[pop_list])
  else $error("%m: pop from empty list %0d", pop_list);

  push_unlisted_id :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !listed[push_id])
  else $error("%m: ID %0d pushed while already listed", push_id);

  pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> pop_id == model_head)
  else $error("%m: list %0d popped %0d, expected %0d", pop_list, pop_id, model_head);

  nonempty_matches :
  assert property (@(posedge clk) disable iff (!rst_n) nonempty == model_nonempty)
  else $error("%m: nonempty %b, model %b", nonempty, model_nonempty);

  // The second ID kept in flops or on the link RAM output is the model's
  for (genvar l = 0; l < LISTS; l++) begin : g_second
    logic [ID_W-1:0] model_second;
    logic model_long;

    always_comb begin
      model_long   = (model[l].size() >= 2);
      model_second = model_long ? model[l][1] : '0;
    end

    second_matches :
    assert property (@(posedge clk) disable iff (!rst_n) model_long |-> second_now[l] == model_second)
    else $error("%m: list %0d second ID %0d, expected %0d", l, second_now[l], model_second);
  end

  link_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_write && link_read |-> link_write_id != link_read_id)
  else $error("%m: link RAM read and written at ID %0d", link_read_id);

  // Helpers of the formal proof: head, tail and every link sit where the
  // model puts them. The links are shadowed from the RAM's write port.
  logic [ID_W-1:0] link_shadow[ENTRIES];

  always_ff @(posedge clk) begin
    if (link_write) begin
      link_shadow[link_write_id] <= push_id;
    end
  end

  for (genvar l = 0; l < LISTS; l++) begin : g_places
    logic model_filled;
    logic [ID_W-1:0] model_first;
    logic [ID_W-1:0] model_last;
    logic links_follow;

    always_comb begin
      model_filled = (model[l].size() != 0);
      model_first  = model_filled ? model[l][0] : '0;
      model_last   = model_filled ? model[l][model[l].size()-1] : '0;
      links_follow = 1'b1;
      for (int p = 0; p + 1 < model[l].size(); p++) begin
        if (link_shadow[model[l][p]] != model[l][p+1]) begin
          links_follow = 1'b0;
        end
      end
    end

    head_at_place :
    assert property (@(posedge clk) disable iff (!rst_n) model_filled |-> head[l] == model_first)
    else $error("%m: list %0d head %0d, expected %0d", l, head[l], model_first);

    tail_at_place :
    assert property (@(posedge clk) disable iff (!rst_n) model_filled |-> tail[l] == model_last)
    else $error("%m: list %0d tail %0d, expected %0d", l, tail[l], model_last);

    link_to_next :
    assert property (@(posedge clk) disable iff (!rst_n) links_follow)
    else $error("%m: list %0d has a link out of order", l);
  end

endmodule

bind akm_mem_ready_lists akm_mem_ready_lists_chk #(
    .LISTS  (LISTS),
    .ENTRIES(ENTRIES)
) u_akm_mem_ready_lists_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(push_valid),
    .push_list(push_list),
    .push_id(push_id),
    .pop_valid(pop_valid),
    .pop_list(pop_list),
    .pop_id(pop_id),
    .nonempty(nonempty),
    .second_now(second_now),
    .link_write(link_write),
    .link_write_id(tail[push_list]),
    .link_read(link_read),
    .link_read_id(link_read_id),
    .head(head),
    .tail(tail)
);
