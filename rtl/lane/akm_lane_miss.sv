// Requests of one lane that missed the translation buffer.
// Each waits in a pending slot (write data in a small RAM) on a lookup of its
// page, and requests to one page share that lookup. A finished lookup fills
// the translation buffer and replays its requests one per cycle with the
// entry it holds. A shootdown sends the lookups of its page out again.
module akm_lane_miss
  import akm_pkg::*;
  import akm_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic          alloc_valid,
    output logic          alloc_ready,
    output logic          alloc_share_full,
    input  akm_lane_req_t alloc_req,

    output logic [NUM_TENANTS-1:0] busy,
    output logic [NUM_TENANTS-1:0] busy_next,
    output logic [NUM_TENANTS-1:0] near_full,

    output logic             replay_valid,
    input  logic             replay_take,
    output akm_lane_req_t    replay_req,
    output logic             replay_err,
    output akm_remap_entry_t replay_entry,

    output logic                            install_valid,
    output logic             [  PAGE_W-1:0] install_page,
    output logic             [TENANT_W-1:0] install_tenant,
    output akm_remap_entry_t                install_entry,

    akm_remap_if.lane remap
);

  logic running;

  akm_lookup_state_e [LANE_LOOKUPS-1:0] lookup_state;
  logic [LANE_LOOKUPS-1:0][PAGE_W-1:0] lookup_page;
  logic [LANE_LOOKUPS-1:0] lookup_shot;
  logic [LANE_LOOKUPS-1:0] lookup_err;
  akm_entry_kept_t [LANE_LOOKUPS-1:0] lookup_entry;
  logic [LANE_LOOKUPS-1:0][LANE_REFS_W-1:0] lookup_refs;
  logic [LANE_LOOKUPS-1:0][LANE_REFS_W-1:0] refs_next;
  logic [LANE_LOOKUPS-1:0][TENANT_W-1:0] lookup_tenant;

  logic [LANE_PENDING-1:0] pending_valid;
  logic [LANE_PENDING-1:0][LANE_LOOKUP_W-1:0] pending_lookup;
  logic [LANE_PENDING-1:0] pending_write;
  logic [LANE_PENDING-1:0] pending_bias_only;
  logic [LANE_PENDING-1:0][LINE_ADDR_W-1:0] pending_line;
  logic [LANE_PENDING-1:0][TENANT_W-1:0] pending_tenant;
  logic [LANE_PENDING-1:0][LANE_TAG_W-1:0] pending_tag;

  logic [PAGE_W-1:0] alloc_page;
  logic [LANE_LOOKUPS-1:0] alloc_match;
  logic match_found;
  logic [LANE_LOOKUP_W-1:0] match_index;
  logic lookup_free_found;
  logic [LANE_LOOKUP_W-1:0] lookup_free_index;
  logic pending_free_found;
  logic [LANE_PENDING_W-1:0] pending_free_index;
  logic alloc_fire;
  logic [LANE_LOOKUP_W-1:0] alloc_lookup;
  logic [LANE_SHARE_W-1:0] tenant_pending;
  logic [LANE_SHARE_W-1:0] tenant_lookups;
  logic pending_share_ok;
  logic lookup_share_ok;
  logic [NUM_TENANTS-1:0][LANE_SHARE_W-1:0] pending_count;
  logic [NUM_TENANTS-1:0][LANE_SHARE_W-1:0] lookup_count;
  logic [NUM_TENANTS-1:0] lookup_closed;

  logic send_load_ok;
  logic send_found;
  logic [LANE_LOOKUP_W-1:0] send_index;
  logic send_load;

  logic [LANE_LOOKUP_W-1:0] answer_index;
  logic answer_stale;
  logic answer_fire;

  logic [LANE_PENDING-1:0] pending_ready;
  logic replay_found;
  logic [LANE_PENDING_W-1:0] replay_index;
  logic replay_load;

  logic held_valid;
  logic [LANE_LOOKUP_W-1:0] held_lookup;
  logic held_write;
  logic held_bias_only;
  logic [LINE_ADDR_W-1:0] held_line;
  logic [TENANT_W-1:0] held_tenant;
  logic [LANE_TAG_W-1:0] held_tag;
  logic [DATA_W-1:0] held_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Allocation: share a lookup of the page or open one
  assign alloc_page = page_of(alloc_req.line);

  always_comb begin
    match_found = 1'b0;
    match_index = '0;
    lookup_free_found = 1'b0;
    lookup_free_index = '0;
    for (int index = LANE_LOOKUPS - 1; index >= 0; index--) begin
      alloc_match[index] = (lookup_state[index] != LOOKUP_IDLE) && (lookup_page[index] == alloc_page);
      if (alloc_match[index]) begin
        match_found = 1'b1;
        match_index = LANE_LOOKUP_W'(index);
      end
      if (lookup_state[index] == LOOKUP_IDLE) begin
        lookup_free_found = 1'b1;
        lookup_free_index = LANE_LOOKUP_W'(index);
      end
    end
  end

  always_comb begin
    pending_free_found = 1'b0;
    pending_free_index = '0;
    for (int index = LANE_PENDING - 1; index >= 0; index--) begin
      if (!pending_valid[index]) begin
        pending_free_found = 1'b1;
        pending_free_index = LANE_PENDING_W'(index);
      end
    end
  end

  // Tenant share
  // A request whose tenant already holds its share of pending requests or
  // open lookups waits in the translate stage, so one tenant's walks can
  // never take every slot from the others.
  always_comb begin
    tenant_pending = '0;
    tenant_lookups = '0;
    for (int index = 0; index < LANE_PENDING; index++) begin
      tenant_pending = tenant_pending
          + LANE_SHARE_W'(pending_valid[index] && (pending_tenant[index] == alloc_req.tenant));
    end
    for (int index = 0; index < LANE_LOOKUPS; index++) begin
      tenant_lookups = tenant_lookups + LANE_SHARE_W'((lookup_state[index] != LOOKUP_IDLE)
          && (lookup_tenant[index] == alloc_req.tenant));
    end
  end

  assign pending_share_ok = tenant_pending < LANE_SHARE_W'(LANE_TENANT_PENDING);
  assign lookup_share_ok = tenant_lookups < LANE_SHARE_W'(LANE_TENANT_LOOKUPS);
  assign alloc_share_full = !pending_share_ok || (!match_found && !lookup_share_ok);

  // Busy tenants
  // The bit is registered from the shares as they stand after this cycle's
  // allocation and release, so it rises in the cycle after the last slot is
  // taken and falls in the cycle after one is freed. A lagging bit let the
  // bank push several requests of a tenant for each slot it freed.
  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      pending_count[tenant] = '0;
      lookup_count[tenant]  = '0;
      lookup_closed[tenant] = 1'b0;
      for (int index = 0; index < LANE_PENDING; index++) begin
        pending_count[tenant] = pending_count[tenant] + LANE_SHARE_W'(pending_valid[index]
            && (pending_tenant[index] == TENANT_W'(tenant)));
      end
      for (int index = 0; index < LANE_LOOKUPS; index++) begin
        lookup_count[tenant] = lookup_count[tenant]
            + LANE_SHARE_W'((lookup_state[index] != LOOKUP_IDLE)
            && (lookup_tenant[index] == TENANT_W'(tenant)));
        lookup_closed[tenant] = lookup_closed[tenant] || ((lookup_state[index] != LOOKUP_IDLE)
            && (refs_next[index] == '0) && (lookup_tenant[index] == TENANT_W'(tenant)));
      end
      near_full[tenant] = (pending_count[tenant] >= LANE_SHARE_W'(LANE_TENANT_PENDING - 1))
          || (lookup_count[tenant] >= LANE_SHARE_W'(LANE_TENANT_LOOKUPS - 1));
    end
  end

  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      logic [LANE_SHARE_W-1:0] pending_after;
      logic [LANE_SHARE_W-1:0] lookups_after;
      pending_after = pending_count[tenant]
          + LANE_SHARE_W'(alloc_fire && (alloc_req.tenant == TENANT_W'(tenant)))
          - LANE_SHARE_W'(replay_load && (pending_tenant[replay_index] == TENANT_W'(tenant)));
      lookups_after = lookup_count[tenant]
          + LANE_SHARE_W'(alloc_fire && !match_found && (alloc_req.tenant == TENANT_W'(tenant)))
          - LANE_SHARE_W'(lookup_closed[tenant]);
      busy_next[tenant] = (pending_after >= LANE_SHARE_W'(LANE_TENANT_PENDING))
          || (lookups_after >= LANE_SHARE_W'(LANE_TENANT_LOOKUPS));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      busy <= busy_next;
    end
  end

  assign alloc_ready = running && pending_free_found && pending_share_ok
      && (match_found || (lookup_free_found && lookup_share_ok));
  assign alloc_fire = alloc_valid && alloc_ready;
  assign alloc_lookup = match_found ? match_index : lookup_free_index;

  // Lookup requests
  always_comb begin
    send_found = 1'b0;
    send_index = '0;
    for (int index = LANE_LOOKUPS - 1; index >= 0; index--) begin
      if (lookup_state[index] == LOOKUP_SEND) begin
        send_found = 1'b1;
        send_index = LANE_LOOKUP_W'(index);
      end
    end
  end

  assign send_load_ok = !remap.req_valid || remap.req_ready;
  assign send_load = send_load_ok && send_found;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remap.req_valid <= 1'b0;
    end else if (send_load_ok) begin
      remap.req_valid <= send_found;
    end
  end

  always_ff @(posedge clk) begin
    if (send_load) begin
      remap.req.page <= lookup_page[send_index];
      remap.req.tag  <= REMAP_TAG_W'(send_index);
    end
  end

  // Answers
  // An answer in the cycle of a shootdown of its page was looked up before
  // the shootdown, so it is dropped like one that was marked earlier.
  assign answer_index = remap.rsp.tag[LANE_LOOKUP_W-1:0];
  assign answer_stale = lookup_shot[answer_index]
      || (remap.shoot_valid && (remap.shoot_page == lookup_page[answer_index]));
  assign answer_fire = remap.rsp_valid;

  assign install_valid = answer_fire && !answer_stale && !remap.rsp.err;
  assign install_page = lookup_page[answer_index];
  assign install_tenant = lookup_tenant[answer_index];
  assign install_entry = remap.rsp.entry;

  // Reference counts: pending requests plus the one held for replay
  always_comb begin
    for (int index = 0; index < LANE_LOOKUPS; index++) begin
      refs_next[index] = lookup_refs[index];
      if (alloc_fire && (alloc_lookup == LANE_LOOKUP_W'(index))) begin
        refs_next[index] = match_found ? refs_next[index] + 1'b1 : LANE_REFS_W'(1);
      end
      if (replay_take && (held_lookup == LANE_LOOKUP_W'(index))) begin
        refs_next[index] = refs_next[index] - 1'b1;
      end
    end
  end

  // Lookup table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < LANE_LOOKUPS; index++) begin
        lookup_state[index] <= LOOKUP_IDLE;
        lookup_shot[index]  <= 1'b0;
        lookup_refs[index]  <= '0;
      end
    end else begin
      for (int index = 0; index < LANE_LOOKUPS; index++) begin
        lookup_refs[index] <= refs_next[index];

        if (remap.shoot_valid && (lookup_page[index] == remap.shoot_page)) begin
          if (lookup_state[index] == LOOKUP_WAIT) begin
            lookup_shot[index] <= 1'b1;
          end else if (lookup_state[index] == LOOKUP_DONE) begin
            lookup_state[index] <= LOOKUP_SEND;
          end
        end

        if (send_load && (send_index == LANE_LOOKUP_W'(index))) begin
          lookup_state[index] <= LOOKUP_WAIT;
        end

        if (answer_fire && (answer_index == LANE_LOOKUP_W'(index))) begin
          lookup_state[index] <= answer_stale ? LOOKUP_SEND : LOOKUP_DONE;
          lookup_shot[index]  <= 1'b0;
        end

        if (alloc_fire && !match_found && (lookup_free_index == LANE_LOOKUP_W'(index))) begin
          lookup_state[index] <= LOOKUP_SEND;
          lookup_shot[index]  <= 1'b0;
        end

        if ((lookup_state[index] != LOOKUP_IDLE) && (refs_next[index] == '0)) begin
          lookup_state[index] <= LOOKUP_IDLE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < LANE_LOOKUPS; index++) begin
      if (alloc_fire && !match_found && (lookup_free_index == LANE_LOOKUP_W'(index))) begin
        lookup_page[index]   <= alloc_page;
        lookup_tenant[index] <= alloc_req.tenant;
      end
      if (answer_fire && !answer_stale && (answer_index == LANE_LOOKUP_W'(index))) begin
        lookup_err[index]   <= remap.rsp.err;
        lookup_entry[index] <= entry_kept(remap.rsp.entry);
      end
    end
  end

  // Pending requests
  always_comb begin
    for (int index = 0; index < LANE_PENDING; index++) begin
      pending_ready[index] = pending_valid[index]
          && (lookup_state[pending_lookup[index]] == LOOKUP_DONE);
    end
  end

  always_comb begin
    replay_found = 1'b0;
    replay_index = '0;
    for (int index = LANE_PENDING - 1; index >= 0; index--) begin
      if (pending_ready[index]) begin
        replay_found = 1'b1;
        replay_index = LANE_PENDING_W'(index);
      end
    end
  end

  assign replay_load = replay_found && (!held_valid || replay_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= '0;
    end else begin
      for (int index = 0; index < LANE_PENDING; index++) begin
        if (alloc_fire && (pending_free_index == LANE_PENDING_W'(index))) begin
          pending_valid[index] <= 1'b1;
        end else if (replay_load && (replay_index == LANE_PENDING_W'(index))) begin
          pending_valid[index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < LANE_PENDING; index++) begin
      if (alloc_fire && (pending_free_index == LANE_PENDING_W'(index))) begin
        pending_lookup[index] <= alloc_lookup;
        pending_write[index] <= alloc_req.write;
        pending_bias_only[index] <= alloc_req.bias_only;
        pending_line[index] <= alloc_req.line;
        pending_tenant[index] <= alloc_req.tenant;
        pending_tag[index] <= alloc_req.tag;
      end
    end
  end

  // Write data of the pending requests
  akm_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(LANE_PENDING)
  ) u_data_ram (
      .clk(clk),
      .we(alloc_fire),
      .waddr(pending_free_index),
      .wdata(alloc_req.data),
      .re(replay_load),
      .raddr(replay_index),
      .rdata(held_data)
  );

  // Replay register
  // The held request takes its entry from the lookup in the cycle it leaves,
  // so a shootdown while it waits is never missed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (replay_load) begin
      held_valid <= 1'b1;
    end else if (replay_take) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_load) begin
      held_lookup <= pending_lookup[replay_index];
      held_write <= pending_write[replay_index];
      held_bias_only <= pending_bias_only[replay_index];
      held_line <= pending_line[replay_index];
      held_tenant <= pending_tenant[replay_index];
      held_tag <= pending_tag[replay_index];
    end
  end

  assign replay_valid = held_valid && (lookup_state[held_lookup] == LOOKUP_DONE);
  assign replay_req = '{
          write: held_write,
          bias_only: held_bias_only,
          line: held_line,
          tenant: held_tenant,
          tag: held_tag,
          data: held_data
      };
  assign replay_err = lookup_err[held_lookup];
  assign replay_entry = entry_full(lookup_entry[held_lookup]);

endmodule
