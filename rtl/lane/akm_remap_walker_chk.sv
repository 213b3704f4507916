// Checker bound to the remap walker
module akm_remap_walker_chk
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input akm_walk_state_e  [       WALKS-1:0]                   walk_state,
    input logic             [       WALKS-1:0][TABLE_LINE_W-1:0] walk_line,
    input logic                                                  mem_req_valid,
    input logic                                                  mem_req_ready,
    input akm_mem_req_t                                          mem_req,
    input logic                                                  rsp_valid,
    input logic                                                  rsp_write,
    input logic             [      WALK_W-1:0]                   rsp_walk,
    input logic                                                  write_valid,
    input logic                                                  write_ready,
    input logic             [      PAGE_W-1:0]                   write_page,
    input akm_remap_entry_t                                      write_entry,
    input logic                                                  write_busy,
    input logic                                                  write_issue,
    input logic             [TABLE_LINE_W-1:0]                   write_line,
    input logic                                                  capture_valid,
    input logic                                                  fault_valid
);

  // One walk per table line
  for (genvar first = 0; first < WALKS; first++) begin : g_first
    for (genvar second = first + 1; second < WALKS; second++) begin : g_second
      walk_lines_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          (walk_state[first] != WALK_IDLE) && (walk_state[second] != WALK_IDLE)
          |-> walk_line[first] != walk_line[second])
      else $error("%m: walks %0d and %0d share line %h", first, second, walk_line[first]);
    end
  end

  // Answers match what is in flight
  read_answer_for_busy_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_write |-> walk_state[rsp_walk] == WALK_BUSY)
  else $error("%m: table read answer for walk %0d not in flight", rsp_walk);

  write_answer_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp_write |-> write_busy)
  else $error("%m: table write answer with no write in flight");

  // One access per table line in flight
  logic write_line_walking;

  always_comb begin
    write_line_walking = 1'b0;
    for (int walk = 0; walk < WALKS; walk++) begin
      if ((walk_state[walk] == WALK_BUSY) && (walk_line[walk] == write_line)) begin
        write_line_walking = 1'b1;
      end
    end
  end

  write_issue_alone :
  assert property (@(posedge clk) disable iff (!rst_n) write_issue |-> !write_line_walking)
  else $error("%m: table write issued with a walk of its line in flight");

  // Requests go to the HBM port of their table line
  request_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req_valid |-> (mem_req.port == MEM_PORT_W'(hbm_port_of(
      mem_req.addr[HBM_ADDR_W-1:LINE_OFFSET_W]
  ))) && (mem_req.addr[MEM_ADDR_W-1:HBM_ADDR_W] == '0) && (mem_req.addr[LINE_OFFSET_W-1:0] == '0))
  else $error("%m: table access to port %0d at %h", mem_req.port, mem_req.addr);

  fault_on_capture :
  assert property (@(posedge clk) disable iff (!rst_n) fault_valid |-> $past(capture_valid))
  else $error("%m: walk fault without a walk answer");

  akm_handshake_chk #(
      .WIDTH($bits(akm_mem_req_t))
  ) u_mem_req_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(mem_req_valid),
      .ready(mem_req_ready),
      .payload(mem_req)
  );

  akm_handshake_chk #(
      .WIDTH(PAGE_W + $bits(akm_remap_entry_t))
  ) u_write_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(write_valid),
      .ready(write_ready),
      .payload({write_page, write_entry})
  );

endmodule

bind akm_remap_walker akm_remap_walker_chk u_akm_remap_walker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .walk_state(walk_state),
    .walk_line(walk_line),
    .mem_req_valid(mem_req_valid),
    .mem_req_ready(mem_req_ready),
    .mem_req(mem_req),
    .rsp_valid(rsp_valid),
    .rsp_write(rsp.write),
    .rsp_walk(rsp_walk),
    .write_valid(write_valid),
    .write_ready(write_ready),
    .write_page(write_page),
    .write_entry(write_entry),
    .write_busy(write_busy),
    .write_issue(write_issue),
    .write_line(write_line),
    .capture_valid(capture_valid),
    .fault_valid(fault_valid)
);
