// Arbiter stimulus with a reference round-robin model.
module tb_lib_arb_env #(
    parameter int unsigned N = 4
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] req;
  logic advance;
  logic [N-1:0] grant;
  logic [INDEX_WIDTH-1:0] grant_idx;
  logic grant_valid;

  int unsigned model_pointer;
  int unsigned errors;
  int unsigned served[N];
  int unsigned longest_wait;
  int unsigned waiting[N];

  akm_rr_arb #(
      .N(N)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .advance(advance),
      .grant(grant),
      .grant_idx(grant_idx),
      .grant_valid(grant_valid)
  );

  initial begin
    req = '0;
    advance = 1'b0;
    model_pointer = 0;
    errors = 0;
    longest_wait = 0;
    for (int i = 0; i < N; i++) begin
      served[i]  = 0;
      waiting[i] = 0;
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR %m: %s", message);
  endtask

  task automatic idle();
    req <= '0;
    advance <= 1'b0;
  endtask

  task automatic clear_counts();
    longest_wait = 0;
    for (int i = 0; i < N; i++) begin
      served[i]  = 0;
      waiting[i] = 0;
    end
  endtask

  // Random requests, each held with some stickiness, random advance
  task automatic run_random(input int unsigned cycles);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      for (int i = 0; i < N; i++) begin
        if ($urandom_range(99) < 30) begin
          req[i] <= ~req[i];
        end
      end
      advance <= ($urandom_range(99) < 60);
      @(posedge clk);
      check_edge();
    end
    idle();
  endtask

  // Every requester asks in every cycle and every grant is taken
  task automatic run_saturated(input int unsigned cycles);
    req <= '1;
    advance <= 1'b1;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      check_edge();
    end
    idle();
  endtask

  // Expected winner, searched circularly from the model pointer
  function automatic int expected_winner();
    for (int offset = 0; offset < N; offset++) begin
      int candidate = (int'(model_pointer) + offset) % N;
      if (req[candidate]) begin
        return candidate;
      end
    end
    return -1;
  endfunction

  task automatic check_edge();
    int winner;
    if (!rst_n) begin
      model_pointer = 0;
      return;
    end
    winner = expected_winner();
    if (grant_valid != (winner >= 0)) begin
      fail($sformatf("grant_valid %0b, req %b", grant_valid, req));
    end else if (winner >= 0) begin
      if (int'(grant_idx) != winner) begin
        fail($sformatf("grant_idx %0d, expected %0d (req %b)", grant_idx, winner, req));
      end
      if (grant != N'(1) << winner) begin
        fail($sformatf("grant %b, expected requester %0d", grant, winner));
      end
    end
    if (advance && winner >= 0) begin
      served[winner]++;
      for (int i = 0; i < N; i++) begin
        if (i == winner || !req[i]) begin
          waiting[i] = 0;
        end else begin
          waiting[i]++;
          if (waiting[i] > longest_wait) begin
            longest_wait = waiting[i];
          end
        end
      end
      model_pointer = (winner + 1) % N;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i]) begin
          waiting[i] = 0;
        end
      end
    end
  endtask

endmodule
