// Checker bound to every lane
module akm_lane_chk
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          bank_req_valid,
    input logic          bank_req_ready,
    input akm_lane_req_t bank_req,
    input logic          mem_req_valid,
    input logic          mem_req_ready,
    input akm_mem_req_t  mem_req,
    input logic          out_push,
    input logic          out_push_ready,
    input logic          err_push,
    input logic          err_push_ready,
    input logic          mig_hit,
    input logic          mig_write_both,
    input logic          mig_write_wait,
    input logic          route_valid
);

  // The output queues keep room for the route stage
  out_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_push_ready)
  else $error("%m: memory queue refused a request");

  err_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) err_push |-> err_push_ready)
  else $error("%m: error queue refused an answer");

  // Requests are full lines on the port of their address
  request_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req_valid |-> (mem_req.strb == '1) && (mem_req.addr[LINE_OFFSET_W-1:0] == '0)
          && (mem_req.port < MEM_PORT_W'(NUM_MEM_PORTS)))
  else $error("%m: malformed memory request");

  hbm_request_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req_valid && (mem_req.port < MEM_PORT_W'(NUM_HBM_PORTS))
      |-> (mem_req.port == MEM_PORT_W'(hbm_port_of(
      mem_req.addr[HBM_ADDR_W-1:LINE_OFFSET_W]
  ))) && (mem_req.addr[MEM_ADDR_W-1:HBM_ADDR_W] == '0))
  else $error("%m: HBM request on port %0d at %h", mem_req.port, mem_req.addr);

  ddr_request_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req_valid && (mem_req.port >= MEM_PORT_W'(NUM_HBM_PORTS))
      |-> mem_req.port == MEM_PORT_W'(NUM_HBM_PORTS)
          + MEM_PORT_W'(ddr_port_of(
      mem_req.addr[MEM_ADDR_W-1:LINE_OFFSET_W]
  )))
  else $error("%m: DDR request on port %0d at %h", mem_req.port, mem_req.addr);

  // The migration hit paths for writes are not built
  no_write_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      route_valid && mig_hit |-> !mig_write_both && !mig_write_wait)
  else $error("%m: migration write_both or write_wait answer, which this lane does not handle");

  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !bank_req_ready)
  else $error("%m: request ready right after reset");

  akm_handshake_chk #(
      .WIDTH($bits(akm_lane_req_t))
  ) u_bank_req_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(bank_req_valid),
      .ready(bank_req_ready),
      .payload(bank_req)
  );

  akm_handshake_chk #(
      .WIDTH($bits(akm_mem_req_t))
  ) u_mem_req_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(mem_req_valid),
      .ready(mem_req_ready),
      .payload(mem_req)
  );

endmodule

bind akm_lane akm_lane_chk u_akm_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bank_req_valid(bank.req_valid),
    .bank_req_ready(bank.req_ready),
    .bank_req(bank.req),
    .mem_req_valid(mem.req_valid),
    .mem_req_ready(mem.req_ready),
    .mem_req(mem.req),
    .out_push(out_push),
    .out_push_ready(out_push_ready),
    .err_push(err_push),
    .err_push_ready(err_push_ready),
    .mig_hit(mig.hit),
    .mig_write_both(mig.write_both),
    .mig_write_wait(mig.write_wait),
    .route_valid(route_valid)
);
