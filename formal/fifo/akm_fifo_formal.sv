// Formal harness for akm_fifo with a tracked word and occupancy checks.
module akm_fifo_formal #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready,
    input logic [WIDTH-1:0] tracked_word
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int unsigned POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic push_ready;
  logic pop_valid;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;

  akm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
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

  // Reset in the first cycle, then whenever the solver likes
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Tracked word
  // Any value can be the tracked one. While a copy of it is inside, no second
  // copy is pushed, so every pop of that value must be this copy. The value
  // is a free input held by an assumption because read_slang drops the
  // anyconst attribute.
  logic [WIDTH-1:0] tracked_word_held;

  always_ff @(posedge clk) begin
    tracked_word_held <= tracked_word;
  end

  always_comb begin
    if (started) begin
      assume (tracked_word == tracked_word_held);
    end
  end

  logic push_fire;
  logic pop_fire;
  logic tracked_push;
  logic tracked_inside;
  logic [COUNT_WIDTH-1:0] ahead;
  logic [COUNT_WIDTH-1:0] model_count;

  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;
  assign tracked_push = push_fire && (push_data == tracked_word);

  always_comb begin
    if (tracked_inside) begin
      assume (!(push_valid && (push_data == tracked_word)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
      tracked_inside <= 1'b0;
      ahead <= '0;
    end else begin
      model_count <= model_count + COUNT_WIDTH'(push_fire) - COUNT_WIDTH'(pop_fire);
      if (tracked_inside) begin
        if (pop_fire && (ahead == '0)) begin
          tracked_inside <= 1'b0;
        end else if (pop_fire) begin
          ahead <= ahead - 1'b1;
        end
      end else if (tracked_push) begin
        tracked_inside <= 1'b1;
        ahead <= model_count - COUNT_WIDTH'(pop_fire);
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      tracked_in_turn :
      assert (!pop_fire || ((pop_data == tracked_word) == (tracked_inside && (ahead == '0))));
      count_matches : assert (count == model_count);
      count_in_range : assert (count <= FULL_COUNT);
      pop_valid_iff_count : assert (pop_valid == (count != '0));
      push_ready_iff_not_full : assert (push_ready == (count != FULL_COUNT));
    end
  end

  // Induction strengthening over the pointers and the storage
  function automatic logic [POINTER_WIDTH-1:0] slot_after(input logic [POINTER_WIDTH-1:0] base,
                                                          input logic [COUNT_WIDTH-1:0] offset);
    logic [COUNT_WIDTH+POINTER_WIDTH-1:0] sum;
    sum = (COUNT_WIDTH + POINTER_WIDTH)'(base) + (COUNT_WIDTH + POINTER_WIDTH)'(offset);
    if (sum >= (COUNT_WIDTH + POINTER_WIDTH)'(DEPTH)) begin
      sum = sum - (COUNT_WIDTH + POINTER_WIDTH)'(DEPTH);
    end
    return POINTER_WIDTH'(sum);
  endfunction

  logic [POINTER_WIDTH-1:0] read_pointer;
  logic [POINTER_WIDTH-1:0] write_pointer;
  logic [WIDTH-1:0] storage[DEPTH];

  assign read_pointer  = u_fifo.read_pointer;
  assign write_pointer = u_fifo.write_pointer;

  for (genvar i = 0; i < DEPTH; i++) begin : g_storage
    assign storage[i] = u_fifo.storage[i];
  end

  always_comb begin
    if (rst_n) begin
      read_pointer_in_range : assert (32'(read_pointer) < DEPTH);
      write_pointer_in_range : assert (32'(write_pointer) < DEPTH);
      pointers_match_count : assert (write_pointer == slot_after(read_pointer, count));
      tracked_ahead_in_range : assert (!tracked_inside || (ahead < count));
      tracked_stored :
      assert (!tracked_inside || (storage[slot_after(read_pointer, ahead)] == tracked_word));
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_single_copy
    always_comb begin
      if (rst_n) begin
        single_copy :
        assert (!(COUNT_WIDTH'(i) < count) || (storage[slot_after(
            read_pointer, COUNT_WIDTH'(i)
        )] != tracked_word) || (tracked_inside && (ahead == COUNT_WIDTH'(i))));
      end
    end
  end

endmodule
