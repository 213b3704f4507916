// Checker bound to every lane
module akm_lane_chk
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               bank_req_valid,
    input logic                               bank_req_ready,
    input akm_lane_req_t                      bank_req,
    input logic                               mem_req_valid,
    input logic                               mem_req_ready,
    input akm_mem_req_t                       mem_req,
    input logic                               out_push,
    input logic                               out_push_ready,
    input logic                               err_push,
    input logic                               err_push_ready,
    input logic                               report_push,
    input logic                               report_push_ready,
    input logic                               accessed_valid,
    input logic                               accessed_ready,
    input logic          [       FRAME_W-1:0] accessed_frame,
    input logic                               route_valid,
    input logic                               first_push,
    input logic                               err_push_tracked,
    input logic                               route_tracked,
    input logic          [    MIG_SLOT_W-1:0] mig_slot,
    input logic          [LINE_IN_PAGE_W-1:0] route_line_in_page,
    input logic                               wdone_valid,
    input logic          [    MIG_SLOT_W-1:0] wdone_slot,
    input logic          [LINE_IN_PAGE_W-1:0] wdone_line_in_page,
    input logic                               park_push,
    input logic          [  PARK_COUNT_W-1:0] park_count,
    input logic          [  PARK_COUNT_W-1:0] front_writes,
    input logic                               second_valid,
    input logic                               route_bias_only,
    input logic                               mig_valid,
    input logic                               mig_bias_only,
    input logic                               alloc_valid,
    input logic                               alloc_ready,
    input logic                               alloc_share_full,
    input logic          [    LANE_ASIDE-1:0] aside_held,
    input logic          [   NUM_TENANTS-1:0] aside_tenants,
    input logic          [   NUM_TENANTS-1:0] holding,
    input logic          [   NUM_TENANTS-1:0] bank_busy,
    input logic                               aside_room,
    input logic                               aside_load,
    input logic          [      TENANT_W-1:0] alloc_tenant,
    input logic                               aside_take,
    input logic          [      TENANT_W-1:0] aside_tenant,
    input akm_lane_req_t                      aside_entry       [LANE_ASIDE],
    input logic                               translate_valid,
    input logic                               translate_free,
    input logic          [    LANE_TAG_W-1:0] translate_tag,
    input logic          [   NUM_TENANTS-1:0] busy,
    input logic          [   NUM_TENANTS-1:0] near_full,
    input logic                               return_valid,
    input logic                               return_take,
    input logic          [      TENANT_W-1:0] return_tenant
);

  // Writes that the migration engine expects a completion for
  logic [MIG_SLOTS-1:0][LINES_PER_PAGE-1:0] write_open;
  logic issue_tracked;

  assign issue_tracked = (first_push && route_tracked) || err_push_tracked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open <= '0;
    end else begin
      if (wdone_valid) begin
        write_open[wdone_slot][wdone_line_in_page] <= 1'b0;
      end
      if (issue_tracked) begin
        write_open[mig_slot][route_line_in_page] <= 1'b1;
      end
    end
  end

  // The output queues keep room for the route stage
  out_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_push_ready)
  else $error("%m: memory queue refused a request");

  err_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) err_push |-> err_push_ready)
  else $error("%m: error queue refused an answer");

  report_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) report_push |-> report_push_ready)
  else $error("%m: accessed-bit report queue refused a report");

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

  // Completions only for writes that hit and did not wait, one per line
  wdone_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      wdone_valid |-> write_open[wdone_slot][wdone_line_in_page])
  else
    $error(
        "%m: completion for slot %0d line %0d with no write out", wdone_slot, wdone_line_in_page
    );

  one_write_per_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_tracked |-> !write_open[mig_slot][route_line_in_page]
          || (wdone_valid && (wdone_slot == mig_slot) && (wdone_line_in_page == route_line_in_page)))
  else $error("%m: second write to slot %0d line %0d", mig_slot, route_line_in_page);

  // Every write in the lane front holds a park place
  park_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_count + front_writes <= PARK_COUNT_W'(LANE_PARK))
  else
    $error("%m: %0d parked and %0d writes on their way exceed the park", park_count, front_writes);

  park_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_push |-> park_count < PARK_COUNT_W'(LANE_PARK))
  else $error("%m: park with no free place");

  // The second write of a write to both places never shares the stage
  second_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(second_valid && route_valid))
  else $error("%m: route stage loaded behind a write to both places");

  // Bias-only reads are answered without memory, park or lookup
  bias_only_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_req_valid && bank_req.bias_only |-> !bank_req.write)
  else $error("%m: bias-only write from the bank");

  bias_only_answered_here :
  assert property (@(posedge clk) disable iff (!rst_n)
      route_valid && route_bias_only |-> err_push && !first_push && !park_push)
  else $error("%m: bias-only read sent on");

  bias_only_not_looked_up :
  assert property (@(posedge clk) disable iff (!rst_n) mig_valid |-> !mig_bias_only)
  else $error("%m: migration lookup for a bias-only read");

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
      .WIDTH(FRAME_W)
  ) u_accessed_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(accessed_valid),
      .ready(accessed_ready),
      .payload(accessed_frame)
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

  // Share wait
  aside_only_share_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      aside_load |-> alloc_valid && !alloc_ready && alloc_share_full && aside_room)
  else $error("%m: a request was set aside that its share did not refuse");

  share_refused_steps_aside :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_ready && alloc_share_full && aside_room |-> aside_load)
  else $error("%m: a share-refused request stayed in the translate stage with room to step aside");

  aside_returns_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      aside_take |-> (aside_held != '0) && !holding[aside_tenant])
  else $error("%m: a request set aside returned while its tenant was busy");

  aside_return_admitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      aside_take |=> !(alloc_valid && alloc_share_full))
  else $error("%m: a request back from the share wait was refused for its share again");

  for (genvar index = 1; index < LANE_ASIDE; index++) begin : g_aside_order
    aside_packed :
    assert property (@(posedge clk) disable iff (!rst_n) aside_held[index] |-> aside_held[index-1])
    else $error("%m: share wait entry %0d held above a free one", index);
  end

  // The bank is not fed a tenant that has a request set aside
  for (genvar tenant = 0; tenant < NUM_TENANTS; tenant++) begin : g_aside_tenant
    aside_keeps_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        aside_tenants[tenant] |-> bank_busy[tenant])
    else $error("%m: tenant %0d has a request set aside but is not busy for the bank", tenant);
  end

  // The tenant of a request set aside shows as busy in the next cycle
  logic aside_loaded;
  logic [TENANT_W-1:0] aside_loaded_tenant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aside_loaded <= 1'b0;
    end else begin
      aside_loaded <= aside_load;
    end
    aside_loaded_tenant <= alloc_tenant;
  end

  aside_tenant_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      aside_loaded |-> bank_busy[aside_loaded_tenant])
  else $error("%m: tenant %0d set aside but not busy", aside_loaded_tenant);

  // Tenants that cannot take a slot, from the shares and the translate stage
  logic [NUM_TENANTS-1:0] full_tenants;

  always_comb begin
    full_tenants = busy;
    if (translate_valid && near_full[alloc_tenant]) begin
      full_tenants[alloc_tenant] = 1'b1;
    end
  end

  // Shadow of the share wait queue
  // Request tags in age order, kept from the loads and the rule alone. The
  // lane's places must hold the same tags in the same order in every cycle,
  // and a take must pick the oldest entry whose tenant can take a slot.
  logic [LANE_ASIDE-1:0] shadow_valid;
  logic [LANE_ASIDE-1:0][LANE_TAG_W-1:0] shadow_tag;
  logic [LANE_ASIDE-1:0][TENANT_W-1:0] shadow_tenant;
  logic [LANE_ASIDE-1:0] next_valid;
  logic [LANE_ASIDE-1:0][LANE_TAG_W-1:0] next_tag;
  logic [LANE_ASIDE-1:0][TENANT_W-1:0] next_tenant;
  logic shadow_overflow;
  logic pick_found;
  int unsigned pick;
  logic [LANE_ASIDE-1:0] place_mismatch;
  logic took;
  logic [LANE_TAG_W-1:0] took_tag;

  always_comb begin
    pick_found = 1'b0;
    pick = 0;
    for (int index = 0; index < LANE_ASIDE; index++) begin
      if (!pick_found && shadow_valid[index] && !full_tenants[shadow_tenant[index]]) begin
        pick_found = 1'b1;
        pick = index;
      end
    end
  end

  always_comb begin
    int unsigned kept;
    kept = 0;
    next_valid = '0;
    next_tag = '0;
    next_tenant = '0;
    shadow_overflow = 1'b0;
    for (int index = 0; index < LANE_ASIDE; index++) begin
      if (shadow_valid[index] && !(aside_take && pick_found && (pick == index))) begin
        next_valid[kept] = 1'b1;
        next_tag[kept] = shadow_tag[index];
        next_tenant[kept] = shadow_tenant[index];
        kept++;
      end
    end
    if (aside_load) begin
      if (kept < LANE_ASIDE) begin
        next_valid[kept] = 1'b1;
        next_tag[kept] = translate_tag;
        next_tenant[kept] = alloc_tenant;
      end else begin
        shadow_overflow = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      took <= 1'b0;
    end else begin
      shadow_valid <= next_valid;
      took <= aside_take;
    end
    shadow_tag <= next_tag;
    shadow_tenant <= next_tenant;
    took_tag <= shadow_tag[pick];
  end

  always_comb begin
    for (int index = 0; index < LANE_ASIDE; index++) begin
      place_mismatch[index] = (aside_held[index] != shadow_valid[index])
          || (shadow_valid[index] && (aside_entry[index].tag != shadow_tag[index]));
    end
  end

  shadow_places :
  assert property (@(posedge clk) disable iff (!rst_n) place_mismatch == '0)
  else $error("%m: share wait places %b differ from the shadow queue", place_mismatch);

  shadow_room :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_overflow)
  else $error("%m: a request set aside into a full share wait queue");

  shadow_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) aside_take |-> pick_found)
  else $error("%m: share wait entry taken while no tenant in the queue can take a slot");

  shadow_take_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) took |-> translate_tag == took_tag)
  else $error("%m: tag %0h back from the share wait, oldest ready is %0h", translate_tag, took_tag);

  shadow_take_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_found && translate_free && !return_valid |-> aside_take)
  else $error("%m: a ready share wait entry was passed over");

  // Returning parked writes
  // A write from the park comes back only while its tenant can take a slot,
  // so it is never refused for its share and never steps aside.
  logic from_park;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      from_park <= 1'b0;
    end else if (translate_free) begin
      from_park <= return_take;
    end
  end

  park_return_free :
  assert property (@(posedge clk) disable iff (!rst_n) return_take |-> !full_tenants[return_tenant])
  else $error("%m: parked write of tenant %0d returned while it held its share", return_tenant);

  park_return_admitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      from_park && translate_valid |-> !(alloc_valid && alloc_share_full))
  else $error("%m: a returning parked write was refused for its share");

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
    .report_push(report_push),
    .report_push_ready(report_push_ready),
    .accessed_valid(accessed.valid),
    .accessed_ready(accessed.ready),
    .accessed_frame(accessed.frame),
    .route_valid(route_valid),
    .first_push(first_push),
    .err_push_tracked(err_push && route_tracked),
    .route_tracked(route_tracked),
    .mig_slot(mig.slot),
    .route_line_in_page(route_line_in_page),
    .wdone_valid(mig.wdone_valid),
    .wdone_slot(mig.wdone_slot),
    .wdone_line_in_page(mig.wdone_line_in_page),
    .park_push(park_push),
    .park_count(park_count),
    .front_writes(front_writes),
    .second_valid(second_valid),
    .route_bias_only(route_bias_only),
    .mig_valid(mig.valid),
    .mig_bias_only(route_next_req.bias_only),
    .alloc_valid(alloc_valid),
    .alloc_ready(alloc_ready),
    .alloc_share_full(alloc_share_full),
    .aside_held(aside_held),
    .aside_tenants(aside_tenants),
    .holding(holding),
    .bank_busy(bank_busy),
    .aside_room(aside_room),
    .aside_load(aside_load),
    .alloc_tenant(translate_req.tenant),
    .aside_take(aside_take),
    .aside_tenant(aside_req.tenant),
    .aside_entry(aside_entry),
    .translate_valid(translate_valid),
    .translate_free(translate_free),
    .translate_tag(translate_req.tag),
    .busy(busy),
    .near_full(near_full),
    .return_valid(return_valid),
    .return_take(return_take),
    .return_tenant(return_req.tenant)
);
