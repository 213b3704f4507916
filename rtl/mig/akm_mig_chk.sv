// Checker bound to the migration engine: ports, caps and reserved slots
module akm_mig_chk
  import akm_pkg::*;
  import akm_mig_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic             [        OPS-1:0]               slot_busy,
    input akm_mig_state_e   [        OPS-1:0]               slot_state,
    input logic                                             commit_busy,
    input logic                                             commit_sending,
    input logic             [ MIG_SLOT_W-1:0]               commit_slot,
    input logic                                             shoot_busy,
    input logic             [ MIG_SLOT_W-1:0]               shoot_slot,
    input logic                                             free_busy,
    input logic             [ MIG_SLOT_W-1:0]               free_slot,
    input logic             [        OPS-1:0]               slot_demote,
    input logic             [        OPS-1:0][TENANT_W-1:0] slot_tenant,
    input logic             [        OPS-1:0]               alloc,
    input logic             [     PAGE_W-1:0]               alloc_page,
    input logic             [   TENANT_W-1:0]               alloc_tenant,
    input logic             [    FRAME_W-1:0]               alloc_frame,
    input logic                                             flip_busy,
    input logic             [     PAGE_W-1:0]               flip_page,
    input logic             [ FLIP_PENDING-1:0]             claim_valid,
    input logic             [ FLIP_PENDING-1:0][PAGE_W-1:0] claim_page,
    input logic                                             demote_valid,
    input logic                                             demote_ready,
    input logic             [    FRAME_W-1:0]               demote_frame,
    input logic             [     PAGE_W-1:0]               demote_page,
    input logic             [   TENANT_W-1:0]               demote_tenant,
    input logic                                             charge_valid,
    input logic             [   TENANT_W-1:0]               charge_tenant,
    input logic             [NUM_TENANTS-1:0]               tokens_ok,
    input logic                                             mem_req_valid,
    input logic                                             mem_req_ready,
    input akm_mem_req_t                                     mem_req,
    input logic                                             mem_rsp_valid,
    input logic                                             mem_rsp_write,
    input logic             [  MEM_TAG_W-1:0]               mem_rsp_tag,
    input logic             [    FRAME_W-1:0]               remap_base,
    input logic                                             queue_push_valid,
    input logic                                             queue_push_ready,
    input logic                                             write_valid,
    input logic                                             write_ready,
    input logic             [     PAGE_W-1:0]               write_page,
    input akm_remap_entry_t                                 write_entry,
    input logic                                             write_done,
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
    input logic             [NUM_TENANTS-1:0]               head_valid,
    input logic                                             table_grant,
    input logic             [ MIG_SLOT_W-1:0]               table_grant_slot
);

  // Every copy slot and the flip slot's table code fit the memory tag
  if ((COPY_SLOT_W + LINE_IN_PAGE_W > MEM_TAG_W) ||
      (COPY_SLOT_W + 2 + BUFFER_W > MEM_TAG_W) || ((1 << COPY_SLOT_W) < OPS)) begin : g_tag_width
    $error("memory tag of %0d bits cannot name %0d copy slots", MEM_TAG_W, OPS);
  end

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

  // Demotion starts
  logic demote_start;
  logic demote_on_claim;

  assign demote_start = alloc[MIG_DEMOTE_SLOT];

  always_comb begin
    demote_on_claim = 1'b0;
    for (int index = 0; index < int'(FLIP_PENDING); index++) begin
      if (claim_valid[index] && (claim_page[index] == alloc_page)) begin
        demote_on_claim = 1'b1;
      end
    end
  end

  demote_off_flip_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      demote_start |-> !(flip_busy && (alloc_page == flip_page)) && !demote_on_claim)
  else $error("%m: demotion of page %h starts under a pending or running flip", alloc_page);

  demote_start_is_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      demote_start |-> demote_valid && demote_ready && (alloc_page == demote_page) &&
      (alloc_tenant == demote_tenant) && (alloc_frame == demote_frame))
  else $error("%m: demotion starts without the offer of page %h", demote_page);

  // The start takes the offer from a copy made a cycle earlier
  demote_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      demote_valid && !demote_ready |=> !demote_valid ||
      $stable({demote_frame, demote_page, demote_tenant}))
  else $error("%m: demotion offer changed before it was taken");

  // The demotion slot demotes, the others promote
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

  // Table reads at the memory source against table writes at the shootdown
  // port. A read is open from its request until its answer, a write from
  // write_valid until write_done, both ends included.
  localparam int unsigned MEM_LINE_W = MEM_ADDR_W - LINE_OFFSET_W;

  logic [MIG_SLOTS-1:0] read_open;
  logic [MIG_SLOTS-1:0][MEM_LINE_W-1:0] read_line;
  logic write_open;
  logic [MEM_LINE_W-1:0] write_line;
  logic [MEM_LINE_W-1:0] write_line_now;
  logic table_read_now;
  logic [MIG_SLOT_W-1:0] table_read_slot;
  logic table_answer_now;
  logic [MIG_SLOT_W-1:0] table_answer_slot;
  logic [MIG_SLOTS-1:0] read_meets_write;

  // Table line of a page: 64 lines per 4 KiB frame, 16 entries per line
  assign write_line_now = (MEM_LINE_W'(remap_base) << 6) + MEM_LINE_W'(write_page >> 4);

  assign table_read_now = mem_req_valid && mem_req_ready && !mem_req.write &&
      mem_req.tag[TAG_TABLE_BIT];
  assign table_read_slot = table_tag_slot(mem_req.tag);
  assign table_answer_now = mem_rsp_valid && !mem_rsp_write && mem_rsp_tag[TAG_TABLE_BIT];
  assign table_answer_slot = table_tag_slot(mem_rsp_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open  <= '0;
      read_line  <= '0;
      write_open <= 1'b0;
      write_line <= '0;
    end else begin
      if (table_answer_now) begin
        read_open[table_answer_slot] <= 1'b0;
      end
      if (table_read_now) begin
        read_open[table_read_slot] <= 1'b1;
        read_line[table_read_slot] <= mem_req.addr[MEM_ADDR_W-1:LINE_OFFSET_W];
      end
      if (write_done) begin
        write_open <= 1'b0;
      end
      if (write_valid && (!write_open || write_done)) begin
        write_open <= 1'b1;
        write_line <= write_line_now;
      end
    end
  end

  always_comb begin
    logic write_any;
    logic [MEM_LINE_W-1:0] line;
    write_any = write_open || write_valid;
    line = write_open ? write_line : write_line_now;
    for (int index = 0; index < int'(MIG_SLOTS); index++) begin
      read_meets_write[index] = write_any && (
          (read_open[index] && (read_line[index] == line)) ||
          (table_read_now && (table_read_slot == MIG_SLOT_W'(index)) &&
           (mem_req.addr[MEM_ADDR_W-1:LINE_OFFSET_W] == line)));
    end
  end

  table_line_alone :
  assert property (@(posedge clk) disable iff (!rst_n) read_meets_write == '0)
  else
    $error(
        "%m: table read of slot mask %b and table write of one line in flight", read_meets_write
    );

  // Only one table read is out, so its answer must name the slot it was
  // granted to, the flip slot included
  logic [MIG_SLOT_W-1:0] table_owner;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_owner <= '0;
    end else if (table_grant) begin
      table_owner <= table_grant_slot;
    end
  end

  table_answer_to_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_answer_now |-> (table_answer_slot == table_owner))
  else
    $error(
        "%m: table answer tagged for slot %0d, read granted to slot %0d",
        table_answer_slot,
        table_owner
    );

  one_table_read_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_read_now |-> !read_open[table_read_slot] || (table_answer_now &&
      (table_answer_slot == table_read_slot)))
  else $error("%m: second table read of slot %0d", table_read_slot);

  // One table write in flight, owned by the slot waiting for it. The same
  // rules are the retirement helpers of the commit proof.
  logic table_write_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_write_out <= 1'b0;
    end else if (write_valid && write_ready) begin
      table_write_out <= 1'b1;
    end else if (write_done) begin
      table_write_out <= 1'b0;
    end
  end

  write_done_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_done |-> table_write_out)
  else $error("%m: table write done without a write out");

  table_write_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_write_out |-> commit_busy && !commit_sending)
  else $error("%m: table write out while the commit is idle or still sending");

  table_write_sending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_sending |-> commit_busy)
  else $error("%m: commit sending while idle");

  retire_slots_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(commit_slot) < MIG_SLOTS) && (32'(shoot_slot) < MIG_SLOTS) && (32'(free_slot) < OPS))
  else $error("%m: retirement slot out of range");

  for (genvar index = 0; index < OPS; index++) begin : g_owner
    commit_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        (slot_state[index] == SLOT_COMMIT_WAIT) ==
        (commit_busy && (commit_slot == MIG_SLOT_W'(index))))
    else $error("%m: slot %0d in state %0d against the table write", index, slot_state[index]);

    shoot_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        shoot_busy && (shoot_slot == MIG_SLOT_W'(index)) |-> slot_state[index] == SLOT_SHOOT)
    else $error("%m: shootdown for slot %0d in state %0d", index, slot_state[index]);

    free_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_busy && (free_slot == MIG_SLOT_W'(index)) |-> slot_state[index] == SLOT_FREE)
    else $error("%m: frame return for slot %0d in state %0d", index, slot_state[index]);
  end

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
    .slot_state(slot_state),
    .commit_busy(u_retire.commit_busy),
    .commit_sending(u_retire.commit_sending),
    .commit_slot(u_retire.commit_slot),
    .shoot_busy(u_retire.shoot_busy),
    .shoot_slot(u_retire.shoot_slot),
    .free_busy(u_retire.free_busy),
    .free_slot(u_retire.free_slot),
    .slot_demote(slot_demote),
    .slot_tenant(slot_tenant),
    .alloc(alloc),
    .alloc_page(alloc_page),
    .alloc_tenant(alloc_tenant),
    .alloc_frame(alloc_frame),
    .flip_busy(flip_busy),
    .flip_page(flip_page),
    .claim_valid(claim_valid),
    .claim_page(claim_page),
    .demote_valid(frame.demote_valid),
    .demote_ready(frame.demote_ready),
    .demote_frame(frame.demote_frame),
    .demote_page(frame.demote_page),
    .demote_tenant(frame.demote_tenant),
    .charge_valid(charge_valid),
    .charge_tenant(charge_tenant),
    .tokens_ok(tokens_ok),
    .mem_req_valid(mem.req_valid),
    .mem_req_ready(mem.req_ready),
    .mem_req(mem.req),
    .mem_rsp_valid(mem.rsp_valid),
    .mem_rsp_write(mem.rsp.write),
    .mem_rsp_tag(mem.rsp.tag),
    .remap_base(cfg.cfg.remap_base),
    .queue_push_valid(u_copy.push_valid),
    .queue_push_ready(u_copy.push_ready),
    .write_valid(shootdown.write_valid),
    .write_ready(shootdown.write_ready),
    .write_page(shootdown.write_page),
    .write_entry(shootdown.write_entry),
    .write_done(shootdown.write_done),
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
    .head_valid(cand.head_valid),
    .table_grant(u_copy.grant_table),
    .table_grant_slot(u_copy.table_index)
);
