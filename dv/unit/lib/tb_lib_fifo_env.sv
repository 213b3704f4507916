// FIFO stimulus and queue model for one FIFO size.
module tb_lib_fifo_env #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);

  logic push_valid;
  logic push_ready;
  logic [WIDTH-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;

  logic [WIDTH-1:0] model[$];
  int unsigned errors;
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned push_percent;
  int unsigned pop_percent;

  akm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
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

  initial begin
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    push_percent = 50;
    pop_percent = 50;
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR %m: %s", message);
  endtask

  // Clears the model, for use while rst_n is low
  task automatic flush_model();
    model.delete();
  endtask

  task automatic idle();
    push_valid <= 1'b0;
    pop_ready  <= 1'b0;
  endtask

  // Random traffic for some cycles. The push side holds its word until taken.
  task automatic run(input int unsigned cycles);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      if (!push_valid || push_ready) begin
        push_valid <= ($urandom_range(99) < push_percent);
        push_data  <= WIDTH'($urandom());
      end
      pop_ready <= ($urandom_range(99) < pop_percent);
      @(posedge clk);
      check_edge();
    end
  endtask

  // Compares the outputs seen at this edge against the model
  task automatic check_edge();
    if (!rst_n) begin
      model.delete();
      return;
    end
    if (int'(count) != model.size()) begin
      fail($sformatf("count %0d, model holds %0d", count, model.size()));
    end
    if (pop_valid != (model.size() != 0)) begin
      fail($sformatf("pop_valid %0b with %0d held", pop_valid, model.size()));
    end
    if (push_ready != (model.size() < DEPTH)) begin
      fail($sformatf("push_ready %0b with %0d held", push_ready, model.size()));
    end
    if (model.size() == DEPTH) begin
      full_cycles++;
    end
    if (pop_valid && pop_ready) begin
      pops++;
      if (model.size() == 0) begin
        fail("pop from an empty model");
      end else begin
        if (pop_data != model[0]) begin
          fail($sformatf("popped %h, expected %h", pop_data, model[0]));
        end
        void'(model.pop_front());
      end
    end
    if (push_valid && push_ready) begin
      pushes++;
      model.push_back(push_data);
    end
  endtask

endmodule
