// Fault capture: a one-entry holding register per source drained round-robin
// into the 16-entry fault queue, one fault per cycle.
// A fault that finds its source's holding register still full, or that drains
// while the queue holds 16 entries, is dropped and reported on overflow.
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

  localparam int unsigned SOURCE_W = $clog2(NUM_FAULT_SOURCES);

  logic [NUM_FAULT_SOURCES-1:0] held_valid;
  akm_fault_t held[NUM_FAULT_SOURCES];
  logic [NUM_FAULT_SOURCES-1:0] drain_grant;
  logic [SOURCE_W-1:0] drain_source;
  logic drain;
  logic queue_ready;
  logic [NUM_FAULT_SOURCES-1:0] refused;

  // One held fault leaves every cycle
  akm_rr_arb #(
      .N(NUM_FAULT_SOURCES)
  ) u_drain_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(held_valid),
      .advance(1'b1),
      .grant(drain_grant),
      .grant_idx(drain_source),
      .grant_valid(drain)
  );

  // Holding registers
  always_comb begin
    for (int unsigned i = 0; i < NUM_FAULT_SOURCES; i++) begin
      refused[i] = fault_valid[i] && held_valid[i] && !drain_grant[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_FAULT_SOURCES; i++) begin
        if (fault_valid[i] && !refused[i]) begin
          held_valid[i] <= 1'b1;
        end else if (drain_grant[i]) begin
          held_valid[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NUM_FAULT_SOURCES; i++) begin
      if (fault_valid[i] && !refused[i]) begin
        held[i] <= fault_in[i];
      end
    end
  end

  // Queue
  akm_fifo #(
      .WIDTH($bits(akm_fault_t)),
      .DEPTH(FAULT_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(drain),
      .push_ready(queue_ready),
      .push_data(held[drain_source]),
      .pop_valid(head_valid),
      .pop_ready(pop),
      .pop_data(head),
      .count(count)
  );

  assign overflow = (drain && !queue_ready) || (refused != '0);

endmodule
