// Lane between one bank and the memory ports.
// A request translates its page in the translation buffer, or waits in the
// miss unit while younger requests go on. A request whose tenant holds its
// share of the miss unit steps aside into a small queue, and the bank is told
// which tenants are busy so that it feeds others. In the cycle it moves to the route
// stage we ask the migration engine about its line, and the route stage picks
// the tier, port and address, parks a write that must wait for a page copy,
// or sends a write to both copies of a page. Memory answers go back to the
// bank, and failed requests and bias-only reads, which never reach memory,
// answer in the free cycles between them.
module akm_lane
  import akm_pkg::*;
  import akm_lane_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input logic clk,
    input logic rst_n,
    akm_cfg_if.unit cfg,
    akm_lane_if.lane bank,
    akm_remap_if.lane remap,
    akm_mig_lookup_if.lane mig,
    akm_hot_report_if.lane hot,
    akm_accessed_if.lane accessed,
    akm_mem_if.src mem,
    akm_fault_if.src fault
);

  localparam int unsigned OUT_COUNT_W = $clog2(LANE_OUT_DEPTH + 1);
  localparam int unsigned ROOM_W = OUT_COUNT_W + 1;
  localparam int unsigned ASIDE_INDEX_W = $clog2(LANE_ASIDE);
  localparam logic [FAULT_SRC_W-1:0] FAULT_SOURCE = FSRC_LANE0 + FAULT_SRC_W'(BANK_ID);

  logic running;

  logic translate_valid;
  akm_lane_req_t translate_req;
  logic translate_leave;
  logic translate_free;
  logic tlb_hit;
  akm_remap_entry_t tlb_entry;

  logic bank_fire;
  logic write_room;
  logic [PARK_COUNT_W-1:0] front_writes;
  logic [PARK_COUNT_W-1:0] park_count;
  logic return_valid;
  logic return_take;
  akm_lane_req_t return_req;
  logic park_push;
  logic park_ready_now;
  logic wake_last;

  logic alloc_valid;
  logic alloc_ready;
  logic alloc_share_full;
  logic [LANE_ASIDE-1:0] aside_held;
  akm_lane_req_t aside_entry[LANE_ASIDE];
  logic [LANE_ASIDE-1:0] aside_entry_ready;
  logic [ASIDE_INDEX_W-1:0] aside_select;
  logic [LANE_ASIDE-1:0] aside_shift;
  logic [LANE_ASIDE:0] aside_held_above;
  logic [LANE_ASIDE-1:0] aside_held_after;
  logic [ASIDE_INDEX_W-1:0] aside_load_index;
  logic aside_room;
  akm_lane_req_t aside_req;
  logic aside_load;
  logic aside_ready;
  logic aside_take;
  logic [NUM_TENANTS-1:0] busy;
  logic [NUM_TENANTS-1:0] busy_next;
  logic [NUM_TENANTS-1:0] near_full;
  logic [NUM_TENANTS-1:0] stage_claim;
  logic [NUM_TENANTS-1:0] holding;
  logic [NUM_TENANTS-1:0] aside_tenants;
  logic [NUM_TENANTS-1:0] bank_busy;
  logic replay_valid;
  logic replay_take;
  akm_lane_req_t replay_req;
  logic replay_err;
  akm_remap_entry_t replay_entry;
  logic install_valid;
  logic [PAGE_W-1:0] install_page;
  logic [TENANT_W-1:0] install_tenant;
  akm_remap_entry_t install_entry;

  logic route_room;
  logic route_hold;
  logic route_load;
  logic translate_take;
  akm_lane_req_t route_next_req;

  logic route_valid;
  akm_lane_req_t route_req;
  logic route_walk_err;
  logic route_bias_dev;
  logic route_home_in_hbm;
  logic [FRAME_W-1:0] route_home_frame;
  logic route_colour;
  logic route_wait;
  logic route_both;
  logic route_to_dest;
  logic route_tracked;
  logic route_in_hbm;
  logic [FRAME_W-1:0] route_frame;
  logic [FRAME_W-1:0] frame_first;
  logic [FRAME_W:0] frame_end;
  logic home_bad;
  logic dest_bad;
  logic frame_bad;
  logic route_fail;
  logic route_bias_only;
  logic [LINE_IN_PAGE_W-1:0] route_line_in_page;
  akm_lane_err_t route_answer;

  logic second_valid;
  logic second_in_hbm;
  logic [FRAME_W-1:0] second_frame;
  logic second_colour;
  logic second_push;

  logic first_push;
  logic push_in_hbm;
  logic [FRAME_W-1:0] push_frame;
  logic [FRAME_W+LINE_IN_PAGE_W-1:0] push_hbm_line;
  akm_mem_req_t push_mem;

  logic out_push;
  logic out_push_ready;
  logic [OUT_COUNT_W-1:0] out_count;
  logic report_push;
  logic report_push_ready;
  logic [OUT_COUNT_W-1:0] report_count;
  logic err_push;
  logic err_push_ready;
  logic [OUT_COUNT_W-1:0] err_count;
  logic err_valid;
  logic err_pop;
  akm_lane_err_t err_head;

  logic rsp_final;
  logic rsp_err;
  logic rsp_tracked;
  logic [MIG_SLOT_W-1:0] rsp_slot;
  logic [LINE_IN_PAGE_W-1:0] rsp_line_in_page;
  logic [1:0] colour_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Translate stage
  // Returning parked writes go ahead of the bank, then the oldest request set
  // aside whose tenant is below its shares again. Both come back only while
  // their tenant can take a slot, because nothing outside the lane holds them
  // back while their tenant is busy. A write from the bank is only
  // taken while a park place is free for it, so that a write held here for
  // want of a place can never keep a parked write from returning.
  assign translate_free = running && (!translate_valid || translate_leave);
  assign return_take = return_valid && translate_free;
  assign aside_take = aside_ready && translate_free && !return_valid;
  assign write_room = (park_count + front_writes) < PARK_COUNT_W'(LANE_PARK);
  assign bank.req_ready = translate_free && !return_valid && !aside_ready
      && (!bank.req.write || write_room);
  assign bank_fire = bank.req_valid && bank.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      translate_valid <= 1'b0;
    end else if (translate_free) begin
      translate_valid <= return_valid || aside_ready || bank_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (return_take) begin
      translate_req <= return_req;
    end else if (aside_take) begin
      translate_req <= aside_req;
    end else if (bank_fire) begin
      translate_req <= bank.req;
    end
  end

  // Share wait
  // A miss refused only for its tenant's share moves here, so the requests
  // behind it keep going. It looks up the translation buffer again when it
  // returns, which keeps the order at a shootdown. A write set aside keeps
  // its park place, because it still counts in front_writes. Entries are kept
  // oldest first and any of them may leave, so a tenant that is below its
  // shares again passes the entries of one that is not.
  assign aside_load = alloc_valid && !alloc_ready && alloc_share_full && aside_room;
  assign aside_room = !aside_held[LANE_ASIDE-1];

  // A request in the translate stage that would take its tenant's last slot
  // counts as taking it, so that an entry does not return behind it only to
  // be refused again.
  for (genvar tenant = 0; tenant < NUM_TENANTS; tenant++) begin : g_claim
    assign stage_claim[tenant] = translate_valid && (translate_req.tenant == TENANT_W'(tenant))
        && near_full[tenant];
  end

  assign holding = busy | stage_claim;

  // Oldest entry whose tenant can take a slot
  always_comb begin
    aside_ready  = 1'b0;
    aside_select = '0;
    for (int index = LANE_ASIDE - 1; index >= 0; index--) begin
      aside_entry_ready[index] = aside_held[index] && !holding[aside_entry[index].tenant];
      if (aside_entry_ready[index]) begin
        aside_ready  = 1'b1;
        aside_select = ASIDE_INDEX_W'(index);
      end
    end
  end

  assign aside_req = aside_entry[aside_select];

  // Entries above the one taken move down, and a new one goes to the first
  // free place after that
  assign aside_held_above = {1'b0, aside_held};

  always_comb begin
    aside_load_index = '0;
    for (int index = 0; index < LANE_ASIDE; index++) begin
      aside_shift[index] = aside_take && (ASIDE_INDEX_W'(index) >= aside_select);
      aside_held_after[index] = aside_shift[index] ? aside_held_above[index+1] : aside_held[index];
    end
    for (int index = LANE_ASIDE - 1; index >= 0; index--) begin
      if (!aside_held_after[index]) begin
        aside_load_index = ASIDE_INDEX_W'(index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aside_held <= '0;
    end else begin
      for (int index = 0; index < LANE_ASIDE; index++) begin
        aside_held[index] <= aside_held_after[index]
            || (aside_load && (aside_load_index == ASIDE_INDEX_W'(index)));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < LANE_ASIDE; index++) begin
      if (aside_load && (aside_load_index == ASIDE_INDEX_W'(index))) begin
        aside_entry[index] <= translate_req;
      end else if (aside_shift[index] && (index < LANE_ASIDE - 1)) begin
        aside_entry[index] <= aside_entry[(index+1)%LANE_ASIDE];
      end
    end
  end

  // Tenants the bank must not feed
  // A tenant with a request set aside stays busy for the bank until the last
  // one is back in, so a freed slot goes to the queue and not to a new
  // request that would be refused in turn.
  always_comb begin
    aside_tenants = '0;
    for (int index = 0; index < LANE_ASIDE; index++) begin
      if (aside_held[index]) begin
        aside_tenants[aside_entry[index].tenant] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_busy <= '0;
    end else begin
      bank_busy <= busy_next | aside_tenants | stage_claim;
    end
  end

  assign bank.busy = bank_busy;

  akm_lane_tlb u_tlb (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_page(page_of(translate_req.line)),
      .lookup_hit(tlb_hit),
      .lookup_entry(tlb_entry),
      .install_valid(install_valid),
      .install_page(install_page),
      .install_tenant(install_tenant),
      .install_entry(install_entry),
      .shoot_valid(remap.shoot_valid),
      .shoot_page(remap.shoot_page)
  );

  assign alloc_valid = translate_valid && !tlb_hit;

  akm_lane_miss u_miss (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_share_full(alloc_share_full),
      .alloc_req(translate_req),
      .busy(busy),
      .busy_next(busy_next),
      .near_full(near_full),
      .replay_valid(replay_valid),
      .replay_take(replay_take),
      .replay_req(replay_req),
      .replay_err(replay_err),
      .replay_entry(replay_entry),
      .install_valid(install_valid),
      .install_page(install_page),
      .install_tenant(install_tenant),
      .install_entry(install_entry),
      .remap(remap)
  );

  // Writes between the bank and the route stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_writes <= '0;
    end else begin
      front_writes <= front_writes + PARK_COUNT_W'(bank_fire && bank.req.write)
          + PARK_COUNT_W'(return_take) - PARK_COUNT_W'(route_valid && route_req.write);
    end
  end

  // Entry to the route stage
  // The output queues keep room for whatever is in the route stage or waits
  // to send the second write, so the route stage never stalls and the
  // migration answer is used in the cycle it arrives. A write to both places
  // holds the entry for one cycle, because the route stage then sends its
  // second write. Replays go first.
  assign route_room = ({1'b0, out_count} + ROOM_W'(route_valid) + ROOM_W'(second_valid)
      < ROOM_W'(LANE_OUT_DEPTH))
      && ({1'b0, report_count} + ROOM_W'(route_valid) + ROOM_W'(second_valid)
      < ROOM_W'(LANE_OUT_DEPTH))
      && ({1'b0, err_count} + ROOM_W'(route_valid) < ROOM_W'(LANE_OUT_DEPTH));
  assign route_hold = route_valid && route_req.write && mig.hit && mig.write_both
      && !mig.write_wait;
  assign replay_take = replay_valid && route_room && !route_hold;
  assign translate_take = translate_valid && tlb_hit && route_room && !route_hold && !replay_valid;
  assign route_load = replay_take || translate_take;
  assign translate_leave = translate_take || (alloc_valid && alloc_ready) || aside_load;
  assign route_next_req = replay_take ? replay_req : translate_req;

  // A bias-only read never goes to memory, so the engine is not asked
  assign mig.valid = route_load && !route_next_req.bias_only;
  assign mig.page = page_of(route_next_req.line);
  assign mig.line_in_page = route_next_req.line[LINE_IN_PAGE_W-1:0];
  assign mig.write = route_next_req.write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route_valid <= 1'b0;
      wake_last   <= 1'b0;
    end else begin
      route_valid <= route_load;
      wake_last   <= mig.wake;
    end
  end

  always_ff @(posedge clk) begin
    if (route_load) begin
      route_req <= route_next_req;
      route_walk_err <= replay_take && replay_err;
      route_bias_dev <= replay_take ? replay_entry.bias_dev : tlb_entry.bias_dev;
      route_home_in_hbm <= replay_take ? replay_entry.in_hbm : tlb_entry.in_hbm;
      route_home_frame <= replay_take ? replay_entry.frame : tlb_entry.frame;
      route_colour <= mig.epoch;
    end
  end

  // Route stage
  // A read of a copied line goes to the destination. A write of a line whose
  // copy is in flight waits in the park, and a write of a copied line goes
  // to the home and the destination.
  assign route_wait = route_req.write && mig.hit && mig.write_wait;
  assign route_both = route_req.write && mig.hit && mig.write_both && !mig.write_wait;
  assign route_bias_only = route_req.bias_only && !route_req.write;
  assign route_to_dest = !route_req.write && !route_bias_only && mig.hit && mig.read_dest;
  assign route_tracked = route_req.write && mig.hit && !mig.write_wait;
  assign route_in_hbm = route_to_dest ? mig.dest.in_hbm : route_home_in_hbm;
  assign route_frame = route_to_dest ? mig.dest.frame : route_home_frame;

  always_ff @(posedge clk) begin
    frame_first <= cfg.cfg.frame_first;
    frame_end   <= {1'b0, cfg.cfg.frame_first} + cfg.cfg.frame_count;
  end

  // Home and destination are checked side by side to keep one compare deep
  assign home_bad = route_home_in_hbm
      && ((route_home_frame < frame_first) || ({1'b0, route_home_frame} >= frame_end));
  assign dest_bad = mig.dest.in_hbm
      && ((mig.dest.frame < frame_first) || ({1'b0, mig.dest.frame} >= frame_end));
  assign frame_bad = route_to_dest ? dest_bad : (home_bad || (route_both && dest_bad));
  assign route_fail = route_walk_err || frame_bad;

  assign route_line_in_page = route_req.line[LINE_IN_PAGE_W-1:0];

  assign park_push = route_valid && route_wait && !route_fail;
  assign park_ready_now = mig.wake || wake_last;
  assign first_push = route_valid && !route_fail && !route_wait && !route_bias_only;
  assign err_push = route_valid && (route_fail || route_bias_only);

  assign route_answer = '{
          write: route_req.write,
          failed: route_fail,
          tag: route_req.tag,
          bias_dev: !route_walk_err && route_bias_dev,
          tracked: route_tracked,
          slot: mig.slot,
          line_in_page: route_line_in_page
      };

  // Second write of a write to both places
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_valid <= 1'b0;
    end else if (first_push && route_both) begin
      second_valid <= 1'b1;
    end else if (second_push) begin
      second_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (first_push && route_both) begin
      second_in_hbm <= mig.dest.in_hbm;
      second_frame  <= mig.dest.frame;
      second_colour <= route_colour;
    end
  end

  // The route registers still hold the write, because the route stage was
  // not loaded behind it
  assign second_push = second_valid && out_push_ready && (!second_in_hbm || report_push_ready);

  // Memory request
  assign out_push = first_push || second_push;
  assign push_in_hbm = second_valid ? second_in_hbm : route_in_hbm;
  assign push_frame = second_valid ? second_frame : route_frame;
  assign push_hbm_line = {push_frame, route_line_in_page};

  always_comb begin
    push_mem.write = route_req.write;
    push_mem.tag   = {route_bias_dev, route_req.tag};
    push_mem.strb  = '1;
    push_mem.data  = route_req.data;
    if (push_in_hbm) begin
      push_mem.port = MEM_PORT_W'(hbm_port_of(push_hbm_line));
      push_mem.addr = MEM_ADDR_W'({push_hbm_line, LINE_OFFSET_W'(0)});
    end else begin
      push_mem.port = MEM_PORT_W'(NUM_HBM_PORTS) + MEM_PORT_W'(ddr_port_of(route_req.line));
      push_mem.addr = MEM_ADDR_W'({route_req.line, LINE_OFFSET_W'(0)});
    end
  end

  akm_fifo #(
      .WIDTH($bits(akm_mem_req_t)),
      .DEPTH(LANE_OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(out_push),
      .push_ready(out_push_ready),
      .push_data(push_mem),
      .pop_valid(mem.req_valid),
      .pop_ready(mem.req_ready),
      .pop_data(mem.req),
      .count(out_count)
  );

  akm_fifo #(
      .WIDTH($bits(akm_lane_err_t)),
      .DEPTH(LANE_OUT_DEPTH)
  ) u_err_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(err_push),
      .push_ready(err_push_ready),
      .push_data(route_answer),
      .pop_valid(err_valid),
      .pop_ready(err_pop),
      .pop_data(err_head),
      .count(err_count)
  );

  // Accessed-bit reports
  // An HBM access is queued for memory and reported in the same cycle. The
  // allocator may hold a report back, and the route room above then stops
  // new accesses until the report queue drains.
  assign report_push = out_push && push_in_hbm;

  akm_fifo #(
      .WIDTH(FRAME_W),
      .DEPTH(LANE_OUT_DEPTH)
  ) u_report_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(report_push),
      .push_ready(report_push_ready),
      .push_data(push_frame),
      .pop_valid(accessed.valid),
      .pop_ready(accessed.ready),
      .pop_data(accessed.frame),
      .count(report_count)
  );

  // Parked writes
  akm_lane_park u_park (
      .clk(clk),
      .rst_n(rst_n),
      .park_valid(park_push),
      .park_ready_now(park_ready_now),
      .park_line(route_req.line),
      .park_tenant(route_req.tenant),
      .park_tag(route_req.tag),
      .park_data(route_req.data),
      .wake(mig.wake),
      .holding(holding),
      .return_valid(return_valid),
      .return_take(return_take),
      .return_req(return_req),
      .count(park_count)
  );

  // Accesses out at memory
  akm_lane_track u_track (
      .clk(clk),
      .rst_n(rst_n),
      .issue_valid(first_push),
      .issue_write(route_req.write),
      .issue_tag(route_req.tag),
      .issue_colour(route_colour),
      .issue_both(route_both),
      .issue_tracked(route_tracked),
      .issue_slot(mig.slot),
      .issue_line_in_page(route_line_in_page),
      .second_valid(second_push),
      .second_colour(second_colour),
      .rsp_valid(mem.rsp_valid),
      .rsp_write(mem.rsp.write),
      .rsp_tag(mem.rsp.tag[LANE_TAG_W-1:0]),
      .rsp_failed(mem.rsp.resp != AXI_RESP_OKAY),
      .rsp_final(rsp_final),
      .rsp_err(rsp_err),
      .rsp_tracked(rsp_tracked),
      .rsp_slot(rsp_slot),
      .rsp_line_in_page(rsp_line_in_page),
      .colour_busy(colour_busy)
  );

  // Epoch
  // An access counts from its lookup, so the route stage and a waiting
  // second write count as busy before they reach the tracker.
  for (genvar colour = 0; colour < 2; colour++) begin : g_epoch
    assign mig.epoch_busy[colour] = colour_busy[colour]
        || (route_valid && !route_bias_only && (route_colour == 1'(colour)))
        || (second_valid && (second_colour == 1'(colour)));
  end

  // Hotness and fault reports
  // The hotness tracker sees one access per request with the page's home
  // tier.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hot.valid   <= 1'b0;
      fault.valid <= 1'b0;
    end else begin
      hot.valid   <= first_push;
      fault.valid <= route_valid && frame_bad && !route_walk_err;
    end
  end

  always_ff @(posedge clk) begin
    if (route_valid) begin
      hot.page <= page_of(route_req.line);
      hot.tenant <= route_req.tenant;
      hot.in_hbm <= route_home_in_hbm;
      fault.fault.kind <= FLT_BAD_FRAME;
      fault.fault.source <= FAULT_SOURCE;
      fault.fault.tenant <= route_req.tenant;
      fault.fault.line <= route_req.line;
    end
  end

  // Answers to the bank and write completions
  // Memory answers cannot wait, so failed requests and bias-only reads use
  // the cycles without one, including the cycle of the first B of a write to
  // both places.
  assign err_pop = err_valid && !rsp_final;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank.rsp_valid  <= 1'b0;
      mig.wdone_valid <= 1'b0;
    end else begin
      bank.rsp_valid <= rsp_final || err_valid;
      mig.wdone_valid <= rsp_final ? (mem.rsp.write && rsp_tracked)
                                   : (err_valid && err_head.write && err_head.tracked);
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_final) begin
      bank.rsp.write <= mem.rsp.write;
      bank.rsp.tag <= mem.rsp.tag[LANE_TAG_W-1:0];
      bank.rsp.err <= rsp_err;
      bank.rsp.bias_dev <= mem.rsp.tag[LANE_TAG_W];
      bank.rsp.data <= mem.rsp.data;
      mig.wdone_slot <= rsp_slot;
      mig.wdone_line_in_page <= rsp_line_in_page;
    end else if (err_valid) begin
      bank.rsp.write <= err_head.write;
      bank.rsp.tag <= err_head.tag;
      bank.rsp.err <= err_head.failed;
      bank.rsp.bias_dev <= err_head.bias_dev;
      bank.rsp.data <= '0;
      mig.wdone_slot <= err_head.slot;
      mig.wdone_line_in_page <= err_head.line_in_page;
    end
  end

endmodule
