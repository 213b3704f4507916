// Checker bound to the remap unit
module akm_remap_chk
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [REMAP_SUBBANKS-1:0] hit_valid,
    input akm_remap_lookup_t [REMAP_SUBBANKS-1:0] hit,
    input logic [NUM_BANKS-1:0][$clog2(REMAP_LANE_FIFO_DEPTH+1)-1:0] queue_count,
    input logic [NUM_BANKS-1:0] head_pop,
    input logic [NUM_BANKS-1:0] head_valid,
    input logic mem_req_valid,
    input logic mem_req_ready,
    input logic mem_req_write,
    input logic [MEM_ADDR_W-LINE_OFFSET_W-1:0] mem_req_line,
    input logic [WALK_W-1:0] mem_req_walk,
    input logic mem_rsp_valid,
    input logic mem_rsp_write,
    input logic [WALK_W-1:0] mem_rsp_walk
);

  // Equal sub-bank latency gives each lane one hit per cycle at most
  for (genvar first = 0; first < REMAP_SUBBANKS; first++) begin : g_first
    for (genvar second = first + 1; second < REMAP_SUBBANKS; second++) begin : g_second
      one_hit_per_lane :
      assert property (@(posedge clk) disable iff (!rst_n)
          hit_valid[first] && hit_valid[second] |-> hit[first].lane != hit[second].lane)
      else
        $error(
            "%m: sub-banks %0d and %0d hit for lane %0d together", first, second, hit[first].lane
        );
    end
  end

  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_lane
    queue_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count[lane]) <= int'(REMAP_LANE_FIFO_DEPTH))
    else $error("%m: lane %0d queue holds %0d", lane, queue_count[lane]);

    pop_only_head :
    assert property (@(posedge clk) disable iff (!rst_n) head_pop[lane] |-> head_valid[lane])
    else $error("%m: lane %0d queue popped while empty", lane);
  end

  // Table accesses in flight, one read per walk and one write
  // The memory never orders two accesses to one line, so a read and a write
  // of one table line must never be out together.
  localparam int unsigned MEM_LINE_W = MEM_ADDR_W - LINE_OFFSET_W;

  logic mem_take;
  logic [WALKS-1:0] read_open;
  logic [WALKS-1:0][MEM_LINE_W-1:0] read_line;
  logic write_open;
  logic [MEM_LINE_W-1:0] write_line;
  logic take_meets_read;
  logic take_meets_write;

  assign mem_take = mem_req_valid && mem_req_ready;

  always_comb begin
    take_meets_read = 1'b0;
    for (int walk = 0; walk < WALKS; walk++) begin
      if (read_open[walk] && (read_line[walk] == mem_req_line)) begin
        take_meets_read = 1'b1;
      end
    end
  end

  assign take_meets_write = write_open && (write_line == mem_req_line);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open  <= '0;
      write_open <= 1'b0;
      read_line  <= '0;
      write_line <= '0;
    end else begin
      if (mem_rsp_valid && mem_rsp_write) begin
        write_open <= 1'b0;
      end else if (mem_rsp_valid) begin
        read_open[mem_rsp_walk] <= 1'b0;
      end
      if (mem_take && mem_req_write) begin
        write_open <= 1'b1;
        write_line <= mem_req_line;
      end else if (mem_take) begin
        read_open[mem_req_walk] <= 1'b1;
        read_line[mem_req_walk] <= mem_req_line;
      end
    end
  end

  table_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_take && mem_req_write |-> !write_open && !take_meets_read)
  else $error("%m: table write of line %h meets an access in flight", mem_req_line);

  table_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_take && !mem_req_write |-> !read_open[mem_req_walk] && !take_meets_write)
  else $error("%m: table read of line %h meets an access in flight", mem_req_line);

  table_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_rsp_valid |-> (mem_rsp_write ? write_open : read_open[mem_rsp_walk]))
  else $error("%m: table answer for walk %0d matches nothing in flight", mem_rsp_walk);

endmodule

bind akm_remap akm_remap_chk u_akm_remap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .hit_valid(hit_valid),
    .hit(hit),
    .queue_count(queue_count),
    .head_pop(head_pop),
    .head_valid(head_valid),
    .mem_req_valid(mem.req_valid),
    .mem_req_ready(mem.req_ready),
    .mem_req_write(mem.req.write),
    .mem_req_line(mem.req.addr[akm_pkg::MEM_ADDR_W-1:akm_pkg::LINE_OFFSET_W]),
    .mem_req_walk(mem.req.tag[akm_lane_pkg::WALK_W-1:0]),
    .mem_rsp_valid(mem.rsp_valid),
    .mem_rsp_write(mem.rsp.write),
    .mem_rsp_walk(mem.rsp.tag[akm_lane_pkg::WALK_W-1:0])
);
