// Checker bound to the migration engine: ports, caps and reserved slots
module akm_mig_chk
  import akm_pkg::*;
  import akm_mig_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic             [        OPS-1:0]               slot_busy,
    input logic             [        OPS-1:0]               slot_demote,
    input logic             [        OPS-1:0][TENANT_W-1:0] slot_tenant,
    input logic             [        OPS-1:0]               alloc,
    input logic                                             charge_valid,
    input logic             [   TENANT_W-1:0]               charge_tenant,
    input logic             [NUM_TENANTS-1:0]               tokens_ok,
    input logic                                             mem_req_valid,
    input logic                                             mem_req_ready,
    input akm_mem_req_t                                     mem_req,
    input logic                                             queue_push_valid,
    input logic                                             queue_push_ready,
    input logic                                             write_valid,
    input logic                                             write_ready,
    input logic             [     PAGE_W-1:0]               write_page,
    input akm_remap_entry_t                                 write_entry,
    input logic                                             shoot_valid,
    input logic                                             shoot_ready,
    input logic             [     PAGE_W-1:0]               shoot_page,
    input logic                                             free_valid,
    input logic                                             free_ready,
    input logic             [    FRAME_W-1:0]               free_frame,
    input logic             [   TENANT_W-1:0]               free_tenant,
    input logic                                             take_valid,
    input logic             [   TENANT_W-1:0]               take_tenant,
    input logic             [NUM_TENANTS-1:0]               avail,
    input logic                                             pop_valid,
    input logic             [   TENANT_W-1:0]               pop_tenant,
    input logic             [NUM_TENANTS-1:0]               head_valid
);

  // At most four operations per tenant
  for (genvar tenant = 0; tenant < NUM_TENANTS; tenant++) begin : g_tenant
    logic [3:0] count;

    always_comb begin
      count = '0;
      for (int index = 0; index < int'(OPS); index++) begin
        if (slot_busy[index] && (slot_tenant[index] == TENANT_W'(tenant))) begin
          count = count + 1'b1;
        end
      end
    end

    tenant_cap :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= TENANT_CAP)
    else $error("%m: tenant %0d runs %0d operations", tenant, count);
  end

  // Slot 6 demotes, the others promote
  for (genvar index = 0; index < OPS; index++) begin : g_slot
    slot_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_busy[index] |-> slot_demote[index] == (index == MIG_DEMOTE_SLOT))
    else $error("%m: slot %0d runs the wrong kind of operation", index);
  end

  one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc))
  else $error("%m: two operations start in one cycle");

  start_into_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc & slot_busy) == '0)
  else $error("%m: start into a busy slot");

  start_with_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> tokens_ok[charge_tenant])
  else $error("%m: tenant %0d charged without a page of tokens", charge_tenant);

  take_with_frame :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> avail[take_tenant])
  else $error("%m: take for tenant %0d without a frame", take_tenant);

  pop_with_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> head_valid[pop_tenant])
  else $error("%m: pop of tenant %0d without a head", pop_tenant);

  queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push_valid |-> queue_push_ready)
  else $error("%m: memory queue full at a push");

  no_request_in_reset :
  assert property (@(posedge clk) !rst_n |-> !mem_req_valid)
  else $error("%m: memory request in reset");

  akm_handshake_chk #(
      .WIDTH($bits(akm_mem_req_t))
  ) u_mem_chk (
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

  akm_handshake_chk #(
      .WIDTH(PAGE_W)
  ) u_shoot_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(shoot_valid),
      .ready(shoot_ready),
      .payload(shoot_page)
  );

  akm_handshake_chk #(
      .WIDTH(FRAME_W + TENANT_W)
  ) u_free_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(free_valid),
      .ready(free_ready),
      .payload({free_frame, free_tenant})
  );

endmodule

bind akm_mig akm_mig_chk u_akm_mig_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_busy(slot_busy),
    .slot_demote(slot_demote),
    .slot_tenant(slot_tenant),
    .alloc(alloc),
    .charge_valid(charge_valid),
    .charge_tenant(charge_tenant),
    .tokens_ok(tokens_ok),
    .mem_req_valid(mem.req_valid),
    .mem_req_ready(mem.req_ready),
    .mem_req(mem.req),
    .queue_push_valid(u_copy.push_valid),
    .queue_push_ready(u_copy.push_ready),
    .write_valid(shootdown.write_valid),
    .write_ready(shootdown.write_ready),
    .write_page(shootdown.write_page),
    .write_entry(shootdown.write_entry),
    .shoot_valid(shootdown.shoot_valid),
    .shoot_ready(shootdown.shoot_ready),
    .shoot_page(shootdown.shoot_page),
    .free_valid(frame.free_valid),
    .free_ready(frame.free_ready),
    .free_frame(frame.free_frame),
    .free_tenant(frame.free_tenant),
    .take_valid(frame.take_valid),
    .take_tenant(frame.take_tenant),
    .avail(frame.avail),
    .pop_valid(cand.pop_valid),
    .pop_tenant(cand.pop_tenant),
    .head_valid(cand.head_valid)
);
