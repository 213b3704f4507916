// Grants from one bank to one host port, held in a RAM until the port sends them.
// The head of the queue is the RAM read register itself. It is refilled in the
// cycle the head leaves, so one queue can send a grant every cycle. The RAM
// holds DEPTH grants and the head one more. The sender reserves room for every
// grant before it can exist, so pushes are never refused.
module akm_host_grant_queue
  import akm_pkg::*;
#(
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            push_valid,
    input  akm_host_grant_t push_data,
    output logic            pop_valid,
    input  logic            pop_ready,
    output akm_host_grant_t pop_data
);

  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);

  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] read_index;
  logic [COUNT_W-1:0] stored;
  logic head_valid;
  logic fetch;

  assign pop_valid = head_valid;

  // The read address equals the write address only when the RAM is empty
  // (no fetch) or full (push refused upstream), so no bypass is needed.
  assign fetch = (stored != '0) && (!head_valid || pop_ready);

  akm_ram_1r1w #(
      .WIDTH($bits(akm_host_grant_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .we(push_valid),
      .waddr(write_index),
      .wdata(push_data),
      .re(fetch),
      .raddr(read_index),
      .rdata(pop_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index <= '0;
      stored <= '0;
      head_valid <= 1'b0;
    end else begin
      if (push_valid) begin
        write_index <= (write_index == LAST_INDEX) ? '0 : write_index + 1'b1;
      end
      if (fetch) begin
        read_index <= (read_index == LAST_INDEX) ? '0 : read_index + 1'b1;
      end
      stored <= stored + COUNT_W'(push_valid) - COUNT_W'(fetch);
      if (fetch) begin
        head_valid <= 1'b1;
      end else if (pop_ready) begin
        head_valid <= 1'b0;
      end
    end
  end

endmodule
