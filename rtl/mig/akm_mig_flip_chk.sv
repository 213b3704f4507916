// Checker bound to the migration engine: the flip slot's fence, wake, drains,
// pending flips and tokens
module akm_mig_flip_chk
  import akm_pkg::*;
  import akm_mig_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              flip_start,
    input logic [    PAGE_W-1:0]             start_page,
    input logic [  TENANT_W-1:0]             start_tenant,
    input logic                              flip_hold,
    input logic [    PAGE_W-1:0]             flip_page,
    input logic                              flip_to_device,
    input logic                              fence_valid,
    input logic                              wake,
    input logic [       OPS-1:0]             slot_busy,
    input logic [       OPS-1:0][PAGE_W-1:0] slot_page,
    input logic [       OPS-1:0]             alloc,
    input logic [    PAGE_W-1:0]             alloc_page,
    input logic [  TENANT_W-1:0]             alloc_tenant,
    input logic [NUM_TENANTS-1:0]            tenant_pending,
    input logic [NUM_TENANTS-1:0]            tokens_rich,
    input logic [NUM_TENANTS-1:0]            pending,
    input logic [NUM_TENANTS-1:0][PAGE_W-1:0] pending_page,
    input logic                              charge_valid,
    input logic [  TENANT_W-1:0]             charge_tenant,
    input logic                              drain_valid,
    input logic                              drain_ready,
    input logic [    PAGE_W-1:0]             drain_page,
    input logic                              drain_to_device,
    input logic                              drain_done,
    input logic                              write_valid,
    input logic                              write_done,
    input logic                              write_err,
    input logic [MIG_SLOT_W-1:0]             commit_slot,
    input logic                              cmd_ready,
    input logic                              cmd_done,
    input logic [ NUM_BANKS-1:0]             req_ready,
    input logic [ NUM_BANKS-1:0]             req_refused
);

  logic running;
  logic drained;
  logic write_failed;
  logic redrain_asked;
  logic redrained;
  logic [OPS-1:0] same_page;
  logic [OPS-1:0] start_same_page;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      drained <= 1'b0;
      write_failed <= 1'b0;
      redrain_asked <= 1'b0;
      redrained <= 1'b0;
    end else begin
      if (flip_start) begin
        running <= 1'b1;
        drained <= 1'b0;
        write_failed <= 1'b0;
        redrain_asked <= 1'b0;
        redrained <= 1'b0;
      end else if (wake) begin
        running <= 1'b0;
      end
      if (running && drain_done) begin
        drained <= 1'b1;
        if (redrain_asked) begin
          redrained <= 1'b1;
        end
      end
      if (running && write_done && write_err && (commit_slot == MIG_SLOT_W'(MIG_FLIP_SLOT))) begin
        write_failed <= 1'b1;
      end
      if (drain_valid && drain_ready && drained) begin
        redrain_asked <= 1'b1;
      end
    end
  end

  for (genvar index = 0; index < OPS; index++) begin : g_slot
    assign same_page[index] = slot_busy[index] && (slot_page[index] == flip_page);
    assign start_same_page[index] = slot_busy[index] && (slot_page[index] == start_page);
  end

  // Fence and wake
  fence_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) fence_valid == (running && !wake))
  else
    $error(
        "%m: fence is %0d while the flip slot is %0s",
        fence_valid,
        running ? "past its start" : "not started"
    );

  fence_page_held :
  assert property (@(posedge clk) disable iff (!rst_n) fence_valid && $past(
      fence_valid
  ) |-> $stable(
      flip_page
  ))
  else $error("%m: fence page changed under the fence");

  wake_once_per_end :
  assert property (@(posedge clk) disable iff (!rst_n) wake |-> running)
  else $error("%m: wake without a flip to end");

  slot_busy_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> flip_hold)
  else $error("%m: flip slot left without a wake");

  // Page ownership
  start_on_free_page :
  assert property (@(posedge clk) disable iff (!rst_n) flip_start |-> (start_same_page == '0))
  else $error("%m: flip of page %h starts while another slot holds it", start_page);

  no_copy_under_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc != '0) && running |-> (alloc_page != flip_page))
  else $error("%m: promotion or demotion of the fenced page %h starts", flip_page);

  no_copy_beside_flip :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> (same_page == '0))
  else $error("%m: another slot holds page %h during its flip", flip_page);

  // Drain before the table write
  write_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && (commit_slot == MIG_SLOT_W'(MIG_FLIP_SLOT)) |-> running && drained)
  else $error("%m: flip writes the table of page %h before its drain is done", flip_page);

  drain_under_fence :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> running &&
      (!drained || (write_failed && !redrain_asked)))
  else $error("%m: drain asked for outside a flip");

  drain_direction :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid |-> (drain_to_device == (drained ? !flip_to_device : flip_to_device)))
  else $error("%m: drain of page %h goes the wrong way", drain_page);

  // A failed table write is drained back before the fence drops
  wake_after_second_drain :
  assert property (@(posedge clk) disable iff (!rst_n) wake && write_failed |-> redrained)
  else $error("%m: flip of page %h ends after a failed table write without a second drain",
              flip_page);

  // Tokens
  charge_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      flip_start |-> !running && charge_valid && (charge_tenant == start_tenant) && (alloc == '0))
  else $error("%m: flip start without exactly its own charge");

  // A tenant with a pending flip starts copies only beyond the flip's tokens
  copy_leaves_flip_tokens :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc != '0) && tenant_pending[alloc_tenant] |-> tokens_rich[alloc_tenant])
  else $error("%m: tenant %0d starts a copy with a flip pending and fewer than %0d tokens",
              alloc_tenant, RICH_TOKENS);

  // Pending flips
  refused_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (req_refused & ~req_ready) == '0)
  else $error("%m: refusal without a take");

  for (genvar tenant = 0; tenant < NUM_TENANTS; tenant++) begin : g_pending
    for (genvar other = tenant + 1; other < NUM_TENANTS; other++) begin : g_other
      pending_pages_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(pending[tenant] && pending[other] && (pending_page[tenant] == pending_page[other])))
      else $error("%m: tenants %0d and %0d both hold a pending flip of page %h", tenant, other,
                  pending_page[tenant]);
    end
  end

  // Nothing is taken in reset
  idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cmd_ready && (req_ready == '0) && !cmd_done &&
      !fence_valid && !wake && !drain_valid)
  else $error("%m: flip port active in reset");

  akm_handshake_chk #(
      .WIDTH(PAGE_W + 1)
  ) u_drain_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(drain_valid),
      .ready(drain_ready),
      .payload({drain_page, drain_to_device})
  );

endmodule

bind akm_mig akm_mig_flip_chk u_akm_mig_flip_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flip_start(flip_start),
    .start_page(u_flip.start_page),
    .start_tenant(flip_start_tenant),
    .flip_hold(flip_hold),
    .flip_page(flip_page),
    .flip_to_device(u_flip.to_device),
    .fence_valid(fence_valid),
    .wake(flip_wake),
    .slot_busy(slot_busy),
    .slot_page(slot_page),
    .alloc(alloc),
    .alloc_page(alloc_page),
    .alloc_tenant(alloc_tenant),
    .tenant_pending(tenant_pending),
    .tokens_rich(tokens_rich),
    .pending(u_flip.pending),
    .pending_page(u_flip.pending_page),
    .charge_valid(charge_valid),
    .charge_tenant(charge_tenant),
    .drain_valid(flip_ctrl.drain_valid),
    .drain_ready(flip_ctrl.drain_ready),
    .drain_page(flip_ctrl.drain_page),
    .drain_to_device(flip_ctrl.drain_to_device),
    .drain_done(flip_ctrl.drain_done),
    .write_valid(shootdown.write_valid),
    .write_done(shootdown.write_done),
    .write_err(shootdown.write_err),
    .commit_slot(u_retire.commit_slot),
    .cmd_ready(flip_ctrl.cmd_ready),
    .cmd_done(flip_ctrl.cmd_done),
    .req_ready(flip_req_ready),
    .req_refused(flip_req_refused)
);
