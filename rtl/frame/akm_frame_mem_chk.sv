// Checker bound to the frame allocator's memory source
module akm_frame_mem_chk
  import akm_pkg::*;
  import akm_frame_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic         [ MEM_SLOTS-1:0]                 slot_busy,
    input logic         [ MEM_SLOTS-1:0][HBM_LINE_W-1:0] slot_line,
    input logic                                          rsp_valid,
    input logic         [MEM_SLOT_W-1:0]                 rsp_slot,
    input logic                                          mem_req_valid,
    input logic                                          mem_req_ready,
    input akm_mem_req_t                                  mem_req
);

  // One access per memory line in flight
  for (genvar first = 0; first < MEM_SLOTS; first++) begin : g_first
    for (genvar second = first + 1; second < MEM_SLOTS; second++) begin : g_second
      slot_lines_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_busy[first] && slot_busy[second] |-> slot_line[first] != slot_line[second])
      else $error("%m: slots %0d and %0d share line %h", first, second, slot_line[first]);
    end
  end

  answer_for_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> slot_busy[rsp_slot])
  else $error("%m: answer for idle slot %0d", rsp_slot);

  akm_handshake_chk #(
      .WIDTH($bits(akm_mem_req_t))
  ) u_req_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(mem_req_valid),
      .ready(mem_req_ready),
      .payload(mem_req)
  );

endmodule

bind akm_frame_mem akm_frame_mem_chk u_akm_frame_mem_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_busy(slot_busy),
    .slot_line(slot_line),
    .rsp_valid(rsp_valid),
    .rsp_slot(rsp_slot),
    .mem_req_valid(mem_req_valid),
    .mem_req_ready(mem_req_ready),
    .mem_req(mem_req)
);
