// Deep queue of accessed-bit reports for one lane.
// Reports are kept in a RAM and read ahead into a two-entry head buffer, so
// one report can leave every cycle. A push reaches the head two cycles later
// at the earliest. count covers the RAM, the read in flight and the head.
module akm_frame_report_fifo
  import akm_pkg::*;
  import akm_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               push_valid,
    output logic               push_ready,
    input  logic [FRAME_W-1:0] push_frame,

    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [FRAME_W-1:0] pop_frame,

    output logic [REPORT_COUNT_W-1:0] count
);

  localparam int unsigned HEAD_DEPTH = 2;

  logic [REPORT_ADDR_W-1:0] write_address;
  logic [REPORT_ADDR_W-1:0] read_address;
  logic [REPORT_COUNT_W-1:0] stored;
  logic push_fire;
  logic pop_fire;
  logic read;
  logic read_q;
  logic [FRAME_W-1:0] read_frame;
  logic [HEAD_DEPTH-1:0][FRAME_W-1:0] head;
  logic [1:0] head_count;
  logic [1:0] head_after_pop;

  assign push_ready = (stored != REPORT_COUNT_W'(REPORT_DEPTH));
  assign push_fire = push_valid && push_ready;
  assign pop_valid = (head_count != '0);
  assign pop_fire = pop_valid && pop_ready;
  assign pop_frame = head[0];

  // Read ahead while the head buffer has room for the word in flight
  assign head_after_pop = head_count - 2'(pop_fire);
  assign read = (stored != '0) && ((head_after_pop + 2'(read_q)) < 2'(HEAD_DEPTH));

  akm_ram_1r1w #(
      .WIDTH(FRAME_W),
      .DEPTH(REPORT_DEPTH)
  ) u_ram (
      .clk(clk),
      .we(push_fire),
      .waddr(write_address),
      .wdata(push_frame),
      .re(read),
      .raddr(read_address),
      .rdata(read_frame)
  );

  // RAM pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_address <= '0;
      read_address <= '0;
      stored <= '0;
      read_q <= 1'b0;
    end else begin
      read_q <= read;
      if (push_fire) begin
        write_address <= write_address + 1'b1;
      end
      if (read) begin
        read_address <= read_address + 1'b1;
      end
      stored <= stored + REPORT_COUNT_W'(push_fire) - REPORT_COUNT_W'(read);
    end
  end

  // Head buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_count <= '0;
    end else begin
      head_count <= head_after_pop + 2'(read_q);
    end
  end

  always_ff @(posedge clk) begin
    if (pop_fire) begin
      head[0] <= (head_count == 2'd2) ? head[1] : read_frame;
      head[1] <= read_frame;
    end else if (read_q) begin
      head[head_count[0]] <= read_frame;
    end
  end

  assign count = stored + REPORT_COUNT_W'(read_q) + REPORT_COUNT_W'(head_count);

endmodule
