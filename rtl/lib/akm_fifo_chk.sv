// Checker bound to every akm_fifo.
module akm_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic                   push_ready,
    input logic [      WIDTH-1:0] push_data,
    input logic                   pop_valid,
    input logic                   pop_ready,
    input logic [      WIDTH-1:0] pop_data,
    input logic [COUNT_WIDTH-1:0] count
);

  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic push_fire;
  logic pop_fire;
  logic [WIDTH-1:0] expected_queue[$];
  logic [WIDTH-1:0] expected_head;
  int unsigned expected_size;
  logic count_tracked;
  logic [COUNT_WIDTH-1:0] count_expected;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  always_comb begin
    expected_size = expected_queue.size();
    expected_head = (expected_size != 0) ? expected_queue[0] : '0;
  end

  // Occupancy, where the count width can hold more than DEPTH
  if (DEPTH + 1 < (2 ** COUNT_WIDTH)) begin : g_count_range
    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= FULL_COUNT)
    else $error("%m: count %0d above depth %0d", count, DEPTH);
  end

  count_step :
  assert property (@(posedge clk) disable iff (!rst_n) count_tracked |-> count == count_expected)
  else $error("%m: count stepped wrongly");

  always_ff @(posedge clk) begin
    count_tracked  <= rst_n;
    count_expected <= count + COUNT_WIDTH'(push_fire) - COUNT_WIDTH'(pop_fire);
  end

  // Flags follow the count
  pop_valid_iff_count :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0))
  else $error("%m: pop_valid disagrees with count");

  push_ready_iff_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (count != FULL_COUNT))
  else $error("%m: push_ready disagrees with count");

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == FULL_COUNT |-> !push_fire)
  else $error("%m: push accepted while full");

  // Order and data
  pop_data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> pop_data == expected_head)
  else $error("%m: popped %h, expected %h", pop_data, expected_head);

  model_depth_matches :
  assert property (@(posedge clk) disable iff (!rst_n) expected_size == int'(count))
  else $error("%m: model holds %0d, count is %0d", expected_size, count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_queue.delete();
    end else begin
      if (pop_fire && expected_queue.size() != 0) begin
        void'(expected_queue.pop_front());
      end
      if (push_fire) begin
        expected_queue.push_back(push_data);
      end
    end
  end

  // Output channel holds while stalled
  akm_handshake_chk #(
      .WIDTH(WIDTH)
  ) u_pop_handshake_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(pop_valid),
      .ready(pop_ready),
      .payload(pop_data)
  );

endmodule

bind akm_fifo akm_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_akm_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data(push_data),
    .pop_valid(pop_valid),
    .pop_ready(pop_ready),
    .pop_data(pop_data),
    .count(count)
);
