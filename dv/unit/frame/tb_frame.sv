// Frame allocator testbench: migration-engine and lane models, a sparse HBM
// and a reference model of frames, counts, the bitmap and the CLOCK hand
module tb_frame;
  import akm_pkg::*;

  localparam bit [21:0] REMAP_BASE = 22'd0;
  localparam bit [21:0] TABLE_BASE = 22'd65536;
  localparam bit [21:0] BITMAP_BASE = 22'd69632;
  localparam bit [21:0] FIRST = 22'd69765;
  localparam int TAKE_WAIT = 3000;
  localparam int SCATTER_LIMIT = 40000;
  localparam int REPORT_QUEUE = 512;

  logic clk;
  logic rst_n;
  longint cycle;
  longint cycle_limit;
  string test_name;
  int errors;

  akm_cfg_if cfg ();
  akm_accessed_if accessed[NUM_BANKS] ();
  akm_frame_if mig ();
  akm_mem_if mem ();
  akm_tier_stat_if stat ();
  akm_fault_if fault ();
  akm_remap_order_if remap_order ();

  assign remap_order.write_pending = 1'b0;

  akm_frame dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .accessed(accessed),
      .mig(mig),
      .remap_order(remap_order),
      .mem(mem),
      .stat(stat),
      .fault(fault)
  );

  tb_frame_mem u_hbm (
      .clk  (clk),
      .rst_n(rst_n),
      .mem  (mem)
  );

  // Reference model
  int frame_count;
  int quota[NUM_TENANTS];
  int minimum[NUM_TENANTS];
  int held[NUM_TENANTS];
  int free_ref;
  bit [3:0] owner[int];
  bit [25:0] owner_page[int];
  bit bad[int];
  int history[bit [35:0]];
  int granted_total;

  // Observed events
  int faults;
  int fault_tenant_seen[$];
  int offers[$];
  bit [25:0] offer_pages[$];
  int offer_tenants[$];
  int drops[NUM_TENANTS];
  int avail_early;

  // Every-cycle avail check
  bit avail_watch;
  int avail_cycles;
  int avail_high;
  int quota_before[NUM_TENANTS];
  int minimum_before[NUM_TENANTS];

  // Lane reports waiting to be driven, and the cycles in which the
  // allocator held one back
  int lane_queue[NUM_BANKS][$];
  bit report_taken[NUM_BANKS];
  int report_refused[NUM_BANKS];
  int queue_most[NUM_BANKS];
  logic [NUM_BANKS-1:0] lane_offering;

  // Clock and cycle watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $display("ERROR watchdog: test did not finish in %0d cycles", cycle_limit);
      $display(
          "rebuild slots %p check %0d unread %0d states %p read_ptr %0d head %0d clear %0d writes %0d issue_line %0d",
          dut.u_rebuild.slot_state, dut.u_rebuild.check_count, dut.u_rebuild.unread_count,
          dut.u_rebuild.check_state, dut.u_rebuild.read_ptr, dut.u_rebuild.check_head,
          dut.u_rebuild.clear_pending, dut.u_rebuild.writes_out, dut.u_rebuild.issue_line);
      $display("mem head %0d conflict %0d busy %h req %0d ready %0d rst %0d", dut.u_mem.head_valid,
               dut.u_mem.conflict, dut.u_mem.slot_busy, mem.req_valid, mem.req_ready, rst_n);
      $display("running %0d head_slot %0d todo %h expanded %b expand %0d hed %0d seq %0d/%0d",
               dut.u_rebuild.running, dut.u_rebuild.head_slot, dut.u_rebuild.slot_todo,
               dut.u_rebuild.slot_expanded, dut.u_rebuild.expand, dut.u_rebuild.head_empty_done,
               dut.u_rebuild.issue_seq, dut.u_rebuild.head_seq);
      $fatal(1);
    end
  end

  // Memory image helpers
  function automatic bit [27:0] table_line(input int frame);
    return {TABLE_BASE + 22'(frame >> 10), 6'((frame >> 4) & 63)};
  endfunction

  function automatic bit [31:0] entry_of(input int frame);
    bit [511:0] data;
    data = u_hbm.peek(table_line(frame));
    return data[32*(frame&15)+:32];
  endfunction

  function automatic void set_entry(input int frame, input bit [31:0] value);
    bit [511:0] data;
    data = u_hbm.peek(table_line(frame));
    data[32*(frame&15)+:32] = value;
    u_hbm.store[table_line(frame)] = data;
  endfunction

  function automatic bit [27:0] remap_line(input bit [25:0] page);
    return {REMAP_BASE + 22'(page >> 10), page[9:4]};
  endfunction

  function automatic void set_remap(input bit [25:0] page, input bit [31:0] value);
    bit [511:0] data;
    data = u_hbm.peek(remap_line(page));
    data[32*page[3:0]+:32] = value;
    u_hbm.store[remap_line(page)] = data;
  endfunction

  function automatic bit [31:0] remap_of(input bit [25:0] page);
    bit [511:0] data;
    data = u_hbm.peek(remap_line(page));
    return data[32*page[3:0]+:32];
  endfunction

  function automatic bit [27:0] bitmap_line(input int frame);
    return {BITMAP_BASE + 22'(frame >> 15), 6'((frame >> 9) & 63)};
  endfunction

  function automatic bit bitmap_bit(input int frame);
    bit [511:0] data;
    data = u_hbm.peek(bitmap_line(frame));
    return data[frame&511];
  endfunction

  function automatic void set_bitmap_bit(input int frame, input bit value);
    bit [511:0] data;
    data = u_hbm.peek(bitmap_line(frame));
    data[frame&511] = value;
    u_hbm.store[bitmap_line(frame)] = data;
  endfunction

  function automatic bit [31:0] valid_entry(input int tenant, input bit [25:0] page);
    return {1'b1, 1'b0, 4'(tenant), page};
  endfunction

  // A frame is free for a tenant within its quota and the others' minimums
  function automatic bit allowed(input int tenant, input int limit[NUM_TENANTS],
                                 input int reserved[NUM_TENANTS]);
    int unused;
    unused = 0;
    for (int other = 0; other < NUM_TENANTS; other++) begin
      if (held[other] < reserved[other]) begin
        unused += reserved[other] - held[other];
      end
    end
    return (held[tenant] < limit[tenant]) && ((held[tenant] < reserved[tenant]) || (free_ref > unused));
  endfunction

  function automatic bit may_take(input int tenant);
    return allowed(tenant, quota, minimum);
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      $display("ERROR %0d: %s", cycle, message);
      errors++;
    end
  endfunction

  // Configuration
  task automatic configure(input int count);
    frame_count = count;
    cfg.cfg = '0;
    cfg.cfg.remap_base = REMAP_BASE;
    cfg.cfg.frame_table_base = TABLE_BASE;
    cfg.cfg.bitmap_base = BITMAP_BASE;
    cfg.cfg.frame_first = FIRST;
    cfg.cfg.frame_count = 23'(count);
    cfg.cfg.free_watermark = 23'd0;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      set_limits(tenant, 0, 0);
    end
  endtask

  function automatic void set_limits(input int tenant, input int limit, input int reserved);
    quota[tenant] = limit;
    minimum[tenant] = reserved;
    cfg.cfg.frame_quota[tenant] = 23'(limit);
    cfg.cfg.frame_min[tenant] = 23'(reserved);
  endfunction

  // Reset and rebuild; the reference expects what the frame table and the
  // remap table in memory say at the end of reset
  task automatic reset_and_rebuild(input int hold_cycles);
    rst_n = 1'b0;
    mig.take_valid = 1'b0;
    mig.free_valid = 1'b0;
    mig.demote_ready = 1'b0;
    repeat (hold_cycles) @(negedge clk);
    expect_rebuild();
    rst_n = 1'b1;
    wait_rebuild();
  endtask

  function automatic void expect_rebuild();
    int kept_total;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      held[tenant] = 0;
    end
    owner.delete();
    owner_page.delete();
    bad.delete();
    kept_total = 0;
    for (int frame = int'(FIRST); frame < int'(FIRST) + frame_count; frame++) begin
      bit [31:0] entry;
      bit [31:0] remap;
      entry = entry_of(frame);
      if (entry[31]) begin
        remap = remap_of(entry[25:0]);
        if (remap[22] && (remap[21:0] == 22'(frame))) begin
          owner[frame] = entry[29:26];
          owner_page[frame] = entry[25:0];
          held[entry[29:26]]++;
          kept_total++;
        end
      end
    end
    free_ref = frame_count - kept_total;
  endfunction

  task automatic wait_rebuild();
    int waited;
    waited = 0;
    while (!stat.rebuild_done) begin
      @(negedge clk);
      waited++;
      if (mig.avail != '0) begin
        avail_early++;
      end
    end
    check(avail_early == 0, "avail high before the rebuild finished");
    $display("rebuild of %0d frames took %0d cycles", frame_count, waited);
  endtask

  // Every usable frame's entry matches the reference once all writes are in
  task automatic check_memory();
    int free_count;
    repeat (400) @(negedge clk);
    for (int frame = int'(FIRST); frame < int'(FIRST) + frame_count; frame++) begin
      bit [31:0] entry;
      entry = entry_of(frame);
      if (bad.exists(frame)) begin
        continue;
      end
      if (owner.exists(frame)) begin
        check(entry == valid_entry(owner[frame], owner_page[frame]), $sformatf(
              "frame %0d entry %h, expected tenant %0d page %h",
              frame,
              entry,
              owner[frame],
              owner_page[frame]
              ));
      end else begin
        check(!entry[31], $sformatf("free frame %0d has a valid entry %h", frame, entry));
      end
    end
    check(int'(stat.free_frames) == free_ref, $sformatf(
          "free frames %0d, reference %0d", stat.free_frames, free_ref));
    check(u_hbm.errors == 0, "memory model reported errors");
  endtask

  // Migration engine: takes
  task automatic take(input int tenant, input bit [25:0] page, output int frame,
                      output bit granted);
    int waited;
    int patience;
    bit err;
    granted = 1'b0;
    frame = -1;
    waited = 0;
    // A take the reference refuses only checks that avail stays low a while
    patience = may_take(tenant) ? TAKE_WAIT : 60;
    @(negedge clk);
    while (!mig.avail[tenant] && waited < patience) begin
      @(negedge clk);
      waited++;
    end
    if (!mig.avail[tenant]) begin
      check(!may_take(tenant) || free_ref == 0, $sformatf(
            "tenant %0d denied a frame for %0d cycles (held %0d quota %0d min %0d free %0d)",
            tenant,
            TAKE_WAIT,
            held[tenant],
            quota[tenant],
            minimum[tenant],
            free_ref
            ));
      return;
    end
    check(may_take(tenant), $sformatf(
          "avail high for tenant %0d held %0d quota %0d min %0d free %0d",
          tenant,
          held[tenant],
          quota[tenant],
          minimum[tenant],
          free_ref
          ));
    mig.take_valid  = 1'b1;
    mig.take_tenant = 4'(tenant);
    mig.take_page   = page;
    @(negedge clk);
    mig.take_valid = 1'b0;
    held[tenant]++;
    free_ref--;
    waited = 0;
    while (!mig.take_done) begin
      @(negedge clk);
      waited++;
      check(waited < 2000, "take_done never came");
      if (waited >= 2000) return;
    end
    frame = int'(mig.take_frame);
    err   = mig.take_err;
    check(frame >= int'(FIRST) && frame < int'(FIRST) + frame_count, $sformatf(
          "frame %0d outside the usable frames", frame));
    check(!owner.exists(frame), $sformatf("frame %0d granted while held", frame));
    check(!bad.exists(frame), $sformatf("frame %0d granted after its write failed", frame));
    granted_total++;
    if (err) begin
      bad[frame] = 1'b1;
      held[tenant]--;
      frame = -1;
    end else begin
      owner[frame] = 4'(tenant);
      owner_page[frame] = page;
      history[{10'(frame), page}] = tenant;
      check(entry_of(frame) == valid_entry(tenant, page), $sformatf(
            "frame %0d entry %h after take", frame, entry_of(frame)));
      granted = 1'b1;
    end
  endtask

  task automatic free(input int frame);
    int tenant;
    tenant = owner[frame];
    @(negedge clk);
    mig.free_valid  = 1'b1;
    mig.free_frame  = 22'(frame);
    mig.free_tenant = 4'(tenant);
    @(posedge clk);
    while (!mig.free_ready) begin
      @(posedge clk);
    end
    @(negedge clk);
    mig.free_valid = 1'b0;
    // The entry write is done when free_ready returns
    while (!mig.free_ready) @(negedge clk);
    owner.delete(frame);
    owner_page.delete(frame);
    held[tenant]--;
    free_ref++;
  endtask

  function automatic int pick_owned(input int tenant);
    int list[$];
    foreach (owner[frame]) begin
      if (tenant < 0 || owner[frame] == tenant) list.push_back(frame);
    end
    return list.size() == 0 ? -1 : list[$urandom_range(list.size()-1)];
  endfunction

  // Lane reports, one per lane per cycle. A report the allocator does not
  // take stays on the lane until it does.
  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_lane
    assign lane_offering[lane] = accessed[lane].valid;

    always @(posedge clk) begin
      report_taken[lane] = accessed[lane].valid && accessed[lane].ready;
      if (rst_n && accessed[lane].valid && !accessed[lane].ready) begin
        report_refused[lane]++;
      end
      if (int'(dut.u_bitmap.queue_count[lane]) > queue_most[lane]) begin
        queue_most[lane] = int'(dut.u_bitmap.queue_count[lane]);
      end
    end

    always @(negedge clk) begin
      // A negative entry is an idle cycle
      if (rst_n && accessed[lane].valid && !report_taken[lane]) begin
        accessed[lane].valid = 1'b1;
      end else if (rst_n && lane_queue[lane].size() != 0 && lane_queue[lane][0] < 0) begin
        void'(lane_queue[lane].pop_front());
        accessed[lane].valid = 1'b0;
        accessed[lane].frame = '0;
      end else if (rst_n && lane_queue[lane].size() != 0) begin
        accessed[lane].valid = 1'b1;
        accessed[lane].frame = 22'(lane_queue[lane].pop_front());
      end else begin
        accessed[lane].valid = 1'b0;
        accessed[lane].frame = '0;
      end
    end
  end

  // A count change must show in avail from the next cycle, and a limit change
  // from the cycle after the one in which it reaches the unit, so each cycle
  // is judged with the counts now and the limits of the cycle before.
  always @(posedge clk) begin
    if (rst_n && avail_watch) begin
      avail_cycles++;
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        if (mig.avail[tenant]) begin
          avail_high++;
          check(allowed(tenant, quota_before, minimum_before), $sformatf(
                "avail high for tenant %0d held %0d quota %0d min %0d free %0d",
                tenant,
                held[tenant],
                quota_before[tenant],
                minimum_before[tenant],
                free_ref
                ));
        end
      end
    end
    quota_before = quota;
    minimum_before = minimum;
  end

  // Nothing leaves the unit while it is in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 1) begin
      check(
          !mem.req_valid && !mig.free_ready && !mig.demote_valid && mig.avail == '0
            && !mig.take_done && mig.quota_drop == '0 && !fault.valid && !stat.rebuild_done,
          $sformatf(
          "output active in reset: req %0d free_ready %0d demote %0d avail %h done %0d drop %h fault %0d rebuild %0d",
          mem.req_valid,
          mig.free_ready,
          mig.demote_valid,
          mig.avail,
          mig.take_done,
          mig.quota_drop,
          fault.valid,
          stat.rebuild_done
          ));
    end
  end

  // Faults, demotion offers and quota drops
  always @(posedge clk) begin
    if (rst_n && fault.valid) begin
      faults++;
      fault_tenant_seen.push_back(int'(fault.fault.tenant));
      if (fault.fault.kind != FLT_FRAME_ERR || fault.fault.source != FSRC_FRAME) begin
        $display("ERROR fault kind %0d source %0d", fault.fault.kind, fault.fault.source);
        errors++;
      end
    end
    if (rst_n && mig.demote_valid && mig.demote_ready) begin
      offers.push_back(int'(mig.demote_frame));
      offer_pages.push_back(mig.demote_page);
      offer_tenants.push_back(int'(mig.demote_tenant));
    end
    if (rst_n) begin
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        if (mig.quota_drop[tenant]) drops[tenant]++;
      end
    end
  end

  // Reference CLOCK hand: from a frame, the next victim and the bits it clears
  function automatic int expected_victim(input int start, input int only_tenant,
                                         ref bit cleared[int]);
    for (int step = 0; step < frame_count + 16; step++) begin
      int frame;
      bit [31:0] entry;
      frame = int'(FIRST) + ((start - int'(FIRST) + step) % frame_count);
      entry = entry_of(frame);
      if (only_tenant >= 0 && !(entry[31] && entry[29:26] == 4'(only_tenant))) begin
        continue;
      end
      if (bitmap_bit(frame) && !cleared.exists(frame)) begin
        cleared[frame] = 1'b1;
        continue;
      end
      if (!entry[31] || held[entry[29:26]] <= minimum[entry[29:26]] || !mig.tokens_ok[entry[29:26]]) begin
        continue;
      end
      return frame;
    end
    return -1;
  endfunction

  // Fill usable frames from the start with pages held by the given tenants
  function automatic void place_frames(input int count, input int tenants,
                                       input int orphan_percent);
    for (int index = 0; index < count; index++) begin
      int frame;
      int tenant;
      bit [25:0] page;
      frame  = int'(FIRST) + index;
      tenant = index % tenants;
      page   = 26'h100000 + 26'(index * 3);
      set_entry(frame, valid_entry(tenant, page));
      if ($urandom_range(99) >= orphan_percent) begin
        set_remap(page, {4'd0, 4'(tenant), 1'b0, 1'b1, 22'(frame)});
      end else begin
        set_remap(page, $urandom_range(1) ? 32'h0 : {4'd0, 4'(tenant), 1'b0, 1'b1, 22'(frame + 1)});
      end
    end
  endfunction

  // Tests

  task automatic test_grant_free();
    int frame;
    bit granted;
    configure(120);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      set_limits(tenant, $urandom_range(20, 4), (tenant < 4) ? $urandom_range(6, 2) : 0);
    end
    reset_and_rebuild(5);
    for (int step = 0; step < 500; step++) begin
      int tenant;
      tenant = $urandom_range(NUM_TENANTS - 1);
      if ($urandom_range(99) < 60 || owner.size() == 0) begin
        take(tenant, 26'($urandom()), frame, granted);
      end else begin
        free(pick_owned(-1));
      end
    end
    // Fill every tenant to its limit and check the minimums on the way
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      while (may_take(
          tenant
      )) begin
        take(tenant, 26'($urandom()), frame, granted);
        if (!granted) break;
      end
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      check(held[tenant] <= quota[tenant], $sformatf("tenant %0d above quota", tenant));
    end
    check_memory();
  endtask

  task automatic test_reuse();
    int frame;
    bit granted;
    int freed[$];
    bit freed_set[int];
    int list_reads;
    configure(40);
    set_limits(1, 100, 0);
    reset_and_rebuild(5);
    do begin
      take(1, 26'($urandom()), frame, granted);
    end while (granted);
    check(owner.size() == 40, $sformatf("%0d of 40 frames granted", owner.size()));
    for (int index = 0; index < 12; index++) begin
      frame = pick_owned(1);
      freed.push_back(frame);
      freed_set[frame] = 1'b1;
      free(frame);
    end
    u_hbm.clear_counts();
    for (int index = 0; index < 12; index++) begin
      take(1, 26'($urandom()), frame, granted);
      check(granted && freed_set.exists(frame), $sformatf(
            "frame %0d was not one of those freed", frame));
      freed_set.delete(frame);
    end
    list_reads = 0;
    foreach (u_hbm.read_count[line]) list_reads += u_hbm.read_count[line];
    $display("list reads for 12 frames: %0d", list_reads);
    check_memory();
  endtask

  task automatic test_frontier();
    int frame;
    bit granted;
    bit seen[int];
    configure(70);
    // Stale links and page numbers in free entries must not matter
    for (int index = 0; index < 70; index++) begin
      set_entry(int'(FIRST) + index, {1'b0, 31'($urandom())});
    end
    set_entry(int'(FIRST) - 1, valid_entry(3, 26'h3));
    set_entry(int'(FIRST) + 70, valid_entry(3, 26'h4));
    set_limits(2, 1000, 0);
    reset_and_rebuild(3);
    check(int'(stat.free_frames) == 70, "free count after rebuild");
    for (int index = 0; index < 70; index++) begin
      take(2, 26'(index), frame, granted);
      check(granted && !seen.exists(frame), $sformatf("frontier frame %0d", frame));
      seen[frame] = 1'b1;
    end
    repeat (50) @(negedge clk);
    check(mig.avail == '0 && stat.free_frames == 0, "frames left after the whole range");
    check(entry_of(int'(FIRST) - 1) == valid_entry(3, 26'h3), "entry below the range changed");
    check(entry_of(int'(FIRST) + 70) == valid_entry(3, 26'h4), "entry above the range changed");
    check_memory();
  endtask

  // Frames freed while the frontier has not yet read their line are written
  // free and left for the frontier, so each must be granted exactly once.
  // Only the first 8 frames are free, so after the rebuild the prefetch FIFO
  // is full and the frontier waits at the next line, whose frames tenant 0
  // holds. Tenant 0 then frees its frames in order, one before every take of
  // tenant 1.
  task automatic test_frontier_free();
    int frame;
    bit granted;
    configure(160);
    for (int index = 0; index < 160; index++) begin
      bit [25:0] page;
      frame = int'(FIRST) + index;
      page  = 26'h100000 + 26'(index);
      if (index < 8) begin
        set_entry(frame, {1'b0, 31'($urandom())});
      end else begin
        set_entry(frame, valid_entry(0, page));
        set_remap(page, {4'd0, 4'd0, 1'b0, 1'b1, 22'(frame)});
      end
    end
    set_limits(0, 1000, 0);
    set_limits(1, 1000, 0);
    reset_and_rebuild(3);
    check(held[0] == 152 && free_ref == 8, "frames held after rebuild");
    repeat (50) @(negedge clk);

    for (int index = 8; index < 160; index++) begin
      free(int'(FIRST) + index);
      take(1, 26'h200000 + 26'(index), frame, granted);
      check(granted, $sformatf("take after the free of frame %0d refused", index));
    end
    do begin
      take(1, 26'h200000 + 26'(owner.size()), frame, granted);
    end while (granted);

    check(held[0] == 0 && held[1] == 160, $sformatf(
          "tenant 1 holds %0d of 160 frames", held[1]));
    check_memory();
  endtask

  task automatic test_bitmap(input bit full_rate);
    bit expected[int];
    int lines;
    int writes;
    configure(600);
    reset_and_rebuild(3);
    // Bits already in memory must survive the merge
    for (int index = 0; index < 40; index++) begin
      int frame;
      frame = int'(FIRST) + $urandom_range(1999);
      set_bitmap_bit(frame, 1'b1);
      expected[frame] = 1'b1;
    end
    u_hbm.clear_counts();
    // A stream: 64 accesses per frame, four lanes, 1,024 frames
    for (int frame = 0; frame < 1024; frame++) begin
      for (int access = 0; access < 16; access ++) begin
        for (int lane = 0; lane < NUM_BANKS; lane++) begin
          lane_queue[lane].push_back(int'(FIRST) + frame);
        end
      end
      expected[int'(FIRST)+frame] = 1'b1;
    end
    foreach (lane_queue[lane]) begin
      while (lane_queue[lane].size() != 0 || lane_offering[lane]) @(negedge clk);
    end
    repeat (600) @(negedge clk);
    lines  = 0;
    writes = 0;
    foreach (u_hbm.write_count[line]) begin
      lines++;
      writes += u_hbm.write_count[line];
      check(u_hbm.write_count[line] <= 2, $sformatf(
            "bitmap line %h written %0d times", line, u_hbm.write_count[line]));
    end
    $display("stream of 65,536 reports: %0d writes to %0d bitmap lines", writes, lines);
    for (int frame = int'(FIRST) - 600; frame < int'(FIRST) + 2600; frame++) begin
      check(bitmap_bit(frame) == expected.exists(frame), $sformatf("bit of frame %0d", frame));
    end
    // Scattered reports over many lines, at full rate or spaced out
    scatter(expected, full_rate ? 0 : 40, 2000);
    check(faults == 0 && u_hbm.errors == 0, "faults or memory errors");
  endtask

  task automatic scatter(ref bit expected[int], input int gap, input int reports);
    int missing;
    int waited;
    for (int index = 0; index < reports; index++) begin
      int frame;
      frame = $urandom_range(4194303);
      lane_queue[index%NUM_BANKS].push_back(frame);
      expected[frame] = 1'b1;
      repeat (gap) lane_queue[index%NUM_BANKS].push_back(-1);
    end
    foreach (lane_queue[lane]) begin
      while (lane_queue[lane].size() != 0 || lane_offering[lane]) @(negedge clk);
    end
    // Scattered lines cost a fill and a write each, so the last bits land
    // well after the last report; give them up to SCATTER_LIMIT cycles
    waited = 0;
    do begin
      repeat (100) @(negedge clk);
      waited += 100;
      missing = 0;
      foreach (expected[frame]) begin
        if (!bitmap_bit(frame)) missing++;
      end
    end while (missing != 0 && waited < SCATTER_LIMIT);
    $display("scattered reports (gap %0d): every bit in memory %0d cycles after the last report",
             gap, waited);
    check(missing == 0, $sformatf(
          "%0d of %0d reported frames have no bit in memory", missing, expected.size()));
  endtask

  // Scattered reports at full rate on four lanes, far more than the cache
  // can turn over, so that every lane's queue fills and the allocator holds
  // the lanes back. No report may be lost.
  task automatic test_bitmap_fill();
    bit expected[int];
    configure(600);
    reset_and_rebuild(3);
    foreach (queue_most[lane]) queue_most[lane] = 0;
    foreach (report_refused[lane]) report_refused[lane] = 0;
    scatter(expected, 0, 8000);
    foreach (queue_most[lane]) begin
      $display("lane %0d: queue held up to %0d reports, %0d cycles held back", lane,
               queue_most[lane], report_refused[lane]);
      check(queue_most[lane] >= REPORT_QUEUE - 8, $sformatf(
            "lane %0d queue reached only %0d of %0d", lane, queue_most[lane], REPORT_QUEUE));
      check(report_refused[lane] != 0, $sformatf("lane %0d was never held back", lane));
    end
    check(faults == 0 && u_hbm.errors == 0, "faults or memory errors");
  endtask

  task automatic test_clock();
    bit cleared[int];
    int victim;
    int expected_first;
    int expected_second;
    int start;
    configure(200);
    place_frames(160, 4, 0);
    for (int index = 0; index < 160; index += 3) set_bitmap_bit(int'(FIRST) + index, 1'b1);
    mig.tokens_ok  = 16'hFFFF;
    mig.quota_wait = '0;
    reset_and_rebuild(3);
    // Tenant 0 is at its minimum and tenant 2 has no tokens
    for (int tenant = 0; tenant < 4; tenant++) set_limits(tenant, 100, 0);
    set_limits(0, 100, held[0]);
    mig.tokens_ok[2] = 1'b0;
    expected_first = expected_victim(int'(FIRST), -1, cleared);
    expected_second = expected_victim(expected_first + 1, -1, cleared);
    cfg.cfg.free_watermark = 23'(free_ref + 1);
    cfg.cfg.demote_enable = 1'b1;
    mig.demote_ready = 1'b0;
    wait_offer(1);
    check(int'(mig.demote_frame) == expected_first, $sformatf(
          "first victim %0d, expected %0d", mig.demote_frame, expected_first));
    check(
        mig.demote_page == owner_page[expected_first] && int'(mig.demote_tenant) == owner[expected_first],
        "first victim page or tenant");
    accept_offer();
    wait_offer(1);
    check(int'(mig.demote_frame) == expected_second, $sformatf(
          "second victim %0d, expected %0d", mig.demote_frame, expected_second));
    cfg.cfg.demote_enable = 1'b0;
    repeat (5) @(negedge clk);
    accept_offer();
    repeat (600) @(negedge clk);
    check(!mig.demote_valid, "offer after demotion was disabled");
    for (int index = 0; index < 160; index++) begin
      int frame;
      frame = int'(FIRST) + index;
      check(bitmap_bit(frame) == ((index % 3 == 0) && !cleared.exists(frame)), $sformatf(
            "accessed bit of frame %0d", frame));
    end
    check(offers.size() == 2, $sformatf("%0d offers", offers.size()));
  endtask

  // All usable frames in one table line and every bit set. The hand passes
  // them all, evaluates the same line again once its clears have landed, and
  // offers the reference hand's victim well before a rest would end.
  task automatic test_clock_one_line();
    bit cleared  [int];
    int expected;
    int waited;
    configure(10);
    place_frames(10, 2, 0);
    for (int index = 0; index < 10; index++) set_bitmap_bit(int'(FIRST) + index, 1'b1);
    mig.tokens_ok  = 16'hFFFF;
    mig.quota_wait = '0;
    reset_and_rebuild(3);
    set_limits(0, 100, 0);
    set_limits(1, 100, 0);
    expected = expected_victim(int'(FIRST), -1, cleared);
    cfg.cfg.free_watermark = 23'(free_ref + 1);
    cfg.cfg.demote_enable = 1'b1;
    mig.demote_ready = 1'b0;
    waited = 0;
    while (!mig.demote_valid && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    check(mig.demote_valid, "no offer within 2,000 cycles");
    check(int'(mig.demote_frame) == expected, $sformatf(
          "victim %0d, expected %0d", mig.demote_frame, expected));
    $display("clock_one_line: victim %0d offered %0d cycles after demotion was enabled",
             mig.demote_frame, waited);
    cfg.cfg.demote_enable = 1'b0;
    accept_offer();
    repeat (600) @(negedge clk);
    for (int index = 0; index < 10; index++) begin
      int frame;
      frame = int'(FIRST) + index;
      check(bitmap_bit(frame) == !cleared.exists(frame), $sformatf(
            "accessed bit of frame %0d", frame));
    end
    check(offers.size() == 1, $sformatf("%0d offers", offers.size()));
  endtask

  task automatic wait_offer(input bit expect_one);
    int waited;
    waited = 0;
    while (!mig.demote_valid && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    check(mig.demote_valid == expect_one, "demotion offer");
  endtask

  task automatic accept_offer();
    mig.demote_ready = 1'b1;
    @(negedge clk);
    mig.demote_ready = 1'b0;
  endtask

  task automatic test_quota_sweep();
    bit cleared[int];
    int expected;
    int reads_before;
    configure(200);
    place_frames(150, 3, 0);
    // Tenant 1's first two frames are hot, other tenants' frames are cold
    set_bitmap_bit(int'(FIRST) + 1, 1'b1);
    set_bitmap_bit(int'(FIRST) + 4, 1'b1);
    set_bitmap_bit(int'(FIRST) + 3, 1'b1);
    mig.tokens_ok  = 16'hFFFF;
    mig.quota_wait = '0;
    reset_and_rebuild(3);
    set_limits(0, held[0] + 10, 0);
    set_limits(1, held[1], 0);
    set_limits(2, held[2], held[2]);
    cfg.cfg.demote_enable = 1'b1;
    expected = expected_victim(int'(FIRST), 1, cleared);
    repeat (20) @(negedge clk);
    check(!mig.demote_valid, "offer without a reason");
    mig.quota_wait[1] = 1'b1;
    wait_offer(1);
    check(int'(mig.demote_frame) == expected && mig.demote_tenant == 4'd1, $sformatf(
          "quota victim %0d tenant %0d, expected %0d", mig.demote_frame, mig.demote_tenant, expected
          ));
    accept_offer();
    mig.quota_wait[1] = 1'b0;
    repeat (400) @(negedge clk);
    check(!bitmap_bit(int'(FIRST) + 1) && !bitmap_bit(int'(FIRST) + 4),
          "tenant 1 bits not cleared");
    check(bitmap_bit(int'(FIRST) + 3), "tenant 0 bit cleared by a tenant 1 sweep");
    // Tenant 2 is at its minimum: one revolution, then a drop
    u_hbm.clear_counts();
    mig.quota_wait[2] = 1'b1;
    while (drops[2] == 0 && !mig.demote_valid) @(negedge clk);
    mig.quota_wait[2] = 1'b0;
    check(!mig.demote_valid, "tenant 2 sweep offered a frame");
    check(drops[2] == 1, "tenant 2 candidate not dropped");
    for (int frame = int'(FIRST); frame < int'(FIRST) + frame_count; frame += 16) begin
      check(u_hbm.read_count.exists(table_line(frame)), $sformatf(
            "line of frame %0d not read", frame));
    end
    repeat (100) @(negedge clk);
    check(drops[2] == 1 && offers.size() == 1, "extra drops or offers");
  endtask

  // Tenant 1 at its quota and waiting, with tenants 0 and 2 below theirs,
  // and the hand's first quota offer checked against the expected victim
  task automatic quota_offer(ref bit cleared[int], output int victim);
    configure(200);
    place_frames(150, 3, 0);
    mig.tokens_ok  = 16'hFFFF;
    mig.quota_wait = '0;
    reset_and_rebuild(3);
    set_limits(0, held[0] + 10, 0);
    set_limits(1, held[1], 0);
    set_limits(2, held[2] + 10, 0);
    cfg.cfg.demote_enable = 1'b1;
    victim = expected_victim(int'(FIRST), 1, cleared);
    mig.quota_wait[1] = 1'b1;
    wait_offer(1);
    check(int'(mig.demote_frame) == victim && mig.demote_tenant == 4'd1, $sformatf(
          "quota victim %0d tenant %0d, expected %0d", mig.demote_frame, mig.demote_tenant, victim
          ));
  endtask

  // The engine holds the quota victim in its demotion slot, and the candidate
  // keeps waiting until the victim's frame comes back
  task automatic test_quota_victim_wait();
    bit cleared[int];
    int victim;
    int frame;
    bit granted;
    int extra_offers;
    quota_offer(cleared, victim);
    accept_offer();

    // Demotion slot busy, candidate still waiting
    extra_offers = 0;
    repeat (3000) begin
      @(negedge clk);
      if (mig.demote_valid) extra_offers++;
    end
    check(extra_offers == 0 && drops[1] == 0, $sformatf(
          "tenant 1 swept again while its victim was out: offer valid %0d cycles, %0d drops",
          extra_offers,
          drops[1]
          ));

    // The victim's frame returns, and the candidate takes a frame
    free(victim);
    repeat (10) @(negedge clk);
    mig.quota_wait[1] = 1'b0;
    take(1, 26'h2abcde, frame, granted);
    check(granted, "candidate got no frame after the victim was freed");
    repeat (1000) @(negedge clk);
    check(offers.size() == 1 && !mig.demote_valid && drops[1] == 0, $sformatf(
          "%0d offers taken, offer valid %0d, %0d drops after the candidate took its frame",
          offers.size(),
          mig.demote_valid,
          drops[1]
          ));
    check_memory();
  endtask

  // TIER_CTRL clears both enables in one write, and the engine's quota_wait
  // falls a cycle after DEMOTE_ENABLE. No drop may follow for the tenant.
  task automatic test_quota_disable();
    int waited;
    // A long revolution, so that no sweep ends on its own in a round
    configure(2000);
    place_frames(150, 3, 0);
    mig.tokens_ok  = 16'hFFFF;
    mig.quota_wait = '0;
    reset_and_rebuild(3);
    for (int tenant = 0; tenant < 3; tenant++) set_limits(tenant, held[tenant], held[tenant]);
    cfg.cfg.demote_enable = 1'b1;
    for (int round = 0; round < 8; round++) begin
      mig.quota_wait[2] = 1'b1;
      repeat (20 + 37 * round) @(negedge clk);
      cfg.cfg.demote_enable = 1'b0;
      @(negedge clk);
      mig.quota_wait[2] = 1'b0;
      repeat (100) @(negedge clk);
      check(drops[2] == 0, $sformatf(
            "round %0d: %0d drops for a tenant no longer waiting", round, drops[2]));
      cfg.cfg.demote_enable = 1'b1;
      repeat (10) @(negedge clk);
    end
    // A tenant still waiting when demotion is disabled is dropped once, and
    // the engine then stops reporting it waiting
    mig.quota_wait[2] = 1'b1;
    repeat (30) @(negedge clk);
    cfg.cfg.demote_enable = 1'b0;
    waited = 0;
    while (drops[2] == 0 && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    mig.quota_wait[2] = 1'b0;
    repeat (100) @(negedge clk);
    check(drops[2] == 1 && offers.size() == 0, $sformatf(
          "%0d drops and %0d offers for a tenant waiting when demotion stopped",
          drops[2],
          offers.size()
          ));
  endtask

  // A quota offer held up by a busy demotion slot is withdrawn once its
  // tenant stops waiting, and is never taken after that
  task automatic test_quota_withdraw();
    bit cleared[int];
    int victim;
    int second;
    int waited;
    quota_offer(cleared, victim);

    // The quota is raised, so the candidate gets a frame and stops waiting
    repeat (50) @(negedge clk);
    set_limits(1, held[1] + 1, 0);
    mig.quota_wait[1] = 1'b0;
    repeat (3) @(negedge clk);
    check(!mig.demote_valid, "quota offer still valid after its tenant stopped waiting");
    mig.demote_ready = 1'b1;
    repeat (500) @(negedge clk);
    mig.demote_ready = 1'b0;
    check(offers.size() == 0 && drops[1] == 0, $sformatf(
          "%0d offers taken and %0d drops after the tenant stopped waiting", offers.size(), drops[1]
          ));

    // Back at quota and waiting, then demotion is disabled while the offer waits
    set_limits(1, held[1], 0);
    mig.quota_wait[1] = 1'b1;
    // The hand went on past the withdrawn victim
    second = expected_victim(victim + 1, 1, cleared);
    wait_offer(1);
    check(int'(mig.demote_frame) == second, $sformatf(
          "second quota victim %0d, expected %0d", mig.demote_frame, second));
    cfg.cfg.demote_enable = 1'b0;
    repeat (3) @(negedge clk);
    check(!mig.demote_valid, "quota offer still valid after demotion was disabled");
    waited = 0;
    while (drops[1] == 0 && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    mig.quota_wait[1] = 1'b0;
    mig.demote_ready  = 1'b1;
    repeat (200) @(negedge clk);
    mig.demote_ready = 1'b0;
    check(offers.size() == 0 && drops[1] == 1, $sformatf(
          "%0d offers taken and %0d drops after demotion was disabled", offers.size(), drops[1]));
    check_memory();
  endtask

  task automatic test_rebuild();
    int frame;
    bit granted;
    configure(300);
    place_frames(220, 7, 30);
    // Free entries with stale links, and pages sharing remap lines
    for (int index = 220; index < 300; index++) begin
      set_entry(int'(FIRST) + index, {1'b0, 9'd0, 22'($urandom())});
    end
    reset_and_rebuild(10);
    check_memory();
    // Counts are right if each tenant gets exactly its headroom
    for (int tenant = 0; tenant < 7; tenant++) begin
      set_limits(tenant, held[tenant] + 2, 0);
    end
    for (int tenant = 0; tenant < 7; tenant++) begin
      for (int index = 0; index < 3; index++) begin
        take(tenant, 26'h200000 + 26'(tenant * 4 + index), frame, granted);
      end
      check(held[tenant] == quota[tenant], $sformatf(
            "tenant %0d got %0d frames", tenant, held[tenant]));
    end
    check_memory();
  endtask

  // A change of the usable range restarts the unit, which rebuilds from memory
  task automatic test_region_change();
    int frame;
    bit granted;
    int waited;
    configure(100);
    set_limits(1, 50, 0);
    set_limits(2, 50, 0);
    reset_and_rebuild(3);
    for (int index = 0; index < 30; index++) begin
      bit [25:0] page;
      page = 26'h10000 + 26'(index);
      take(1 + index % 2, page, frame, granted);
      if (granted && index % 3 != 0)
        set_remap(page, {4'd0, 4'(1 + index % 2), 1'b0, 1'b1, 22'(frame)});
    end
    repeat (300) @(negedge clk);
    // The bitmap gathers reports up to the change
    for (int index = 0; index < 8; index++)
      lane_queue[index%NUM_BANKS].push_back(int'(FIRST) + index);
    repeat (20) @(negedge clk);
    frame_count = 64;
    cfg.cfg.frame_count = 23'd64;
    waited = 0;
    while (stat.rebuild_done && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(!stat.rebuild_done, "no restart after the range changed");
    expect_rebuild();
    avail_early = 0;
    wait_rebuild();
    check_memory();
    // Each tenant gets exactly its headroom in the new range
    set_limits(1, held[1] + 1, 0);
    set_limits(2, held[2] + 1, 0);
    repeat (2) take(1, 26'h20000 + 26'(held[1]), frame, granted);
    repeat (2) take(2, 26'h21000 + 26'(held[2]), frame, granted);
    check(held[1] == quota[1] && held[2] == quota[2], "headroom after the restart");
    check_memory();
  endtask

  // Frames kept by the rebuild and freed before the frontier reaches them
  // must come back exactly once
  task automatic test_rebuild_free();
    int frame;
    bit granted;
    int kept[$];
    configure(200);
    place_frames(200, 4, 40);
    reset_and_rebuild(3);
    set_limits(9, 1000, 0);
    foreach (owner[frame]) kept.push_back(frame);
    kept.shuffle();
    foreach (kept[index]) begin
      if (index % 2 == 0) free(kept[index]);
    end
    do begin
      take(9, 26'h300000 + 26'(owner.size()), frame, granted);
      if (granted && $urandom_range(3) == 0) begin
        free(pick_owned(-1));
      end
    end while (granted);
    check(free_ref == 0 && owner.size() == 200, $sformatf("%0d frames held at the end", owner.size()
          ));
    check_memory();
  endtask

  // Memory errors on every other kind of access
  task automatic test_memory_errors();
    int frame;
    bit granted;
    int clear_frame;
    int lost_line[$];
    int isolated;
    bit cleared[int];
    int expected;
    int freed[$];
    configure(160);
    place_frames(120, 3, 50);
    // An orphan whose remap read fails is kept by the rebuild
    isolated = int'(FIRST) + 121;
    set_entry(isolated, valid_entry(2, 26'h3ff_0000));
    set_remap(26'h3ff_0000, 32'h0);
    u_hbm.fail_reads[remap_line(26'h3ff_0000)] = 1;
    // The clear write of one line fails, and a table read fails twice
    clear_frame = -1;
    for (int index = 16; index < 120 && clear_frame < 0; index++) begin
      bit [31:0] remap;
      remap = remap_of(entry_of(int'(FIRST) + index) [25:0]);
      if (!(remap[22] && remap[21:0] == 22'(int'(FIRST) + index)))
        clear_frame = int'(FIRST) + index;
    end
    u_hbm.fail_writes[table_line(clear_frame)]   = 1;
    u_hbm.fail_reads[table_line(int'(FIRST)+70)] = 2;
    reset_and_rebuild(3);
    // Rebuild reference: the kept orphan, and the orphans of the failed line
    owner[isolated] = 4'd2;
    owner_page[isolated] = 26'h3ff_0000;
    held[2]++;
    free_ref--;
    for (int index = 0; index < 160; index++) begin
      int candidate;
      bit [31:0] entry;
      candidate = int'(FIRST) + index;
      entry = entry_of(candidate);
      if (table_line(
              candidate
          ) == table_line(
              clear_frame
          ) && entry[31] && !owner.exists(
              candidate
          )) begin
        bad[candidate] = 1'b1;
        free_ref--;
      end
    end
    check(faults == 4, $sformatf("%0d faults after the rebuild, expected 4", faults));
    check_memory();

    // A failed hand read restarts the window and finds the same victim
    mig.tokens_ok = '1;
    for (int tenant = 0; tenant < 3; tenant++) set_limits(tenant, 200, 0);
    expected = expected_victim(int'(FIRST), -1, cleared);
    u_hbm.fail_reads[table_line(expected)] = 1;
    cfg.cfg.free_watermark = 23'(free_ref + 1);
    cfg.cfg.demote_enable = 1'b1;
    wait_offer(1);
    check(int'(mig.demote_frame) == expected, $sformatf(
          "victim %0d after a failed read, expected %0d", mig.demote_frame, expected));
    cfg.cfg.demote_enable = 1'b0;
    repeat (5) @(negedge clk);
    accept_offer();
    check(faults == 5, $sformatf("%0d faults after the hand read", faults));

    // A failed bitmap fill keeps the bits gathered on chip
    frame = int'(FIRST) + 1000;
    u_hbm.fail_reads[bitmap_line(frame)] = 1;
    lane_queue[0].push_back(frame);
    repeat (600) @(negedge clk);
    check(bitmap_bit(frame) && faults == 6, "bit after a failed bitmap fill");

    // A failed link read drops the rest of the list
    set_limits(6, 1000, 0);
    do begin
      take(6, 26'h380000 + 26'(owner.size()), frame, granted);
    end while (granted);
    // Eight frames fill the prefetch FIFO and three more make a list of
    // freed[10], freed[9], freed[8], whose link from freed[9] is read
    repeat (11) begin
      frame = pick_owned(6);
      freed.push_back(frame);
      free(frame);
    end
    u_hbm.fail_reads[table_line(freed[9])] = 1;
    for (int index = 0; index < 8; index++) begin
      take(6, 26'h3a0000 + 26'(index), frame, granted);
      check(granted && frame == freed[index], $sformatf("grant %0d from the FIFO", index));
    end
    take(6, 26'h3a0010, frame, granted);
    check(granted && frame == freed[10], "first frame from the list");
    take(6, 26'h3a0011, frame, granted);
    check(granted && frame == freed[9], "head after the failed link read");
    bad[freed[8]] = 1'b1;
    free_ref--;
    repeat (200) @(negedge clk);
    check(mig.avail[6] == 1'b0, "frame granted from a dropped list");
    check(faults == 7, $sformatf("%0d faults at the end, expected 7", faults));
    check_memory();
  endtask

  // Quotas move around the held counts and tenant 2's minimum reserves every
  // free frame or none, between takes and frees of tenants 0 and 1, so that
  // avail falls in many cycles right after a limit change. Tenant 2 never
  // takes, and its minimum is raised only while the free count is above
  // every unused minimum.
  task automatic test_avail_limits();
    int frame;
    bit granted;
    int changes;
    configure(64);
    set_limits(0, 20, 0);
    set_limits(1, 20, 0);
    set_limits(2, 64, 0);
    reset_and_rebuild(3);
    repeat (20) @(negedge clk);
    avail_watch = 1'b1;
    avail_cycles = 0;
    avail_high = 0;
    changes = 0;
    for (int index = 0; index < 10; index++) begin
      take(index % 2, 26'h10000 + 26'(index), frame, granted);
      check(granted, "take before the limit changes refused");
    end

    for (int step = 0; step < 600; step++) begin
      int tenant;
      int choice;
      tenant = $urandom_range(1);
      choice = $urandom_range(99);
      if (choice < 35) begin
        set_limits(tenant, (held[tenant] == 0) ? $urandom_range(2) : held[tenant] - 1 + $urandom_range(3), 0);
        changes++;
      end else if (choice < 65) begin
        if (minimum[2] != 0) begin
          set_limits(2, 64, 0);
          changes++;
        end else if (free_ref > 1) begin
          set_limits(2, 64, free_ref - 1 + $urandom_range(2));
          changes++;
        end
      end else if (choice < 85) begin
        take(tenant, 26'h20000 + 26'(step), frame, granted);
      end else begin
        frame = pick_owned(tenant);
        if (frame >= 0) free(frame);
      end
      repeat ($urandom_range(12)) @(negedge clk);
    end

    avail_watch = 1'b0;
    $display("avail checked in %0d cycles after %0d limit changes, high in %0d tenant-cycles",
             avail_cycles, changes, avail_high);
    check(avail_high > 1000, "avail was rarely high, so the check saw little");
    check_memory();
  endtask

  // Tenant 0 sits at its quota, so avail is low for it, and then its quota and
  // minimum are raised in one write. Avail may follow the new limits a cycle
  // late, and nothing may stop the run in the cycle of the write.
  task automatic test_avail_raise();
    int frame;
    bit granted;
    configure(64);
    set_limits(0, 4, 0);
    reset_and_rebuild(3);
    repeat (20) @(negedge clk);
    avail_watch = 1'b1;
    for (int index = 0; index < 4; index++) begin
      take(0, 26'h30000 + 26'(index), frame, granted);
      check(granted, "take below the quota refused");
    end
    repeat (30) @(negedge clk);
    set_limits(0, held[0] + 5, held[0] + 2);
    repeat (30) @(negedge clk);
    take(0, 26'h30010, frame, granted);
    check(granted, "take after the limits were raised refused");
    avail_watch = 1'b0;
    check_memory();
  endtask

  task automatic test_take_error();
    int frame;
    bit granted;
    int failed_frame;
    configure(48);
    set_limits(5, 100, 0);
    reset_and_rebuild(3);
    // The next frame from the frontier is the first usable one
    u_hbm.fail_writes[table_line(int'(FIRST))] = 1;
    take(5, 26'h77, frame, granted);
    check(!granted && bad.exists(int'(FIRST)), "take with a failed entry write");
    repeat (5) @(negedge clk);
    check(faults == 1 && fault_tenant_seen[0] == 5, "FRAME_ERR for the failed take");
    // A failed frontier read is retried
    u_hbm.fail_reads[table_line(int'(FIRST)+16)] = 2;
    for (int round = 0; round < 6; round++) begin
      while (may_take(
          5
      )) begin
        take(5, 26'($urandom()), frame, granted);
        if (!granted && !may_take(5)) break;
      end
      for (int index = 0; index < 20; index++) free(pick_owned(5));
    end
    check(faults == 3, $sformatf("%0d faults, expected 3", faults));
    check_memory();
  endtask

  task automatic test_reset_traffic();
    int frame;
    bit granted;
    configure(150);
    for (int tenant = 0; tenant < 8; tenant++) set_limits(tenant, 30, 2);
    reset_and_rebuild(3);
    for (int round = 0; round < 3; round++) begin
      fork
        begin
          for (int step = 0; step < 200; step++) begin
            int tenant;
            tenant = $urandom_range(7);
            if ($urandom_range(99) < 65 || owner.size() == 0) begin
              bit [25:0] page;
              page = 26'($urandom());
              take(tenant, page, frame, granted);
              // The engine commits most promotions into the remap table
              if (granted && $urandom_range(99) < 70) begin
                set_remap(page, {4'd0, 4'(tenant), 1'b0, 1'b1, 22'(frame)});
              end
            end else begin
              frame = pick_owned(-1);
              if (remap_of(owner_page[frame]) != 0) set_remap(owner_page[frame], 32'h0);
              free(frame);
            end
            if ($urandom_range(3) == 0) lane_queue[step%NUM_BANKS].push_back(pick_owned(-1));
          end
        end
        begin
          repeat ($urandom_range(3000, 500)) @(negedge clk);
        end
      join_any
      disable fork;
      foreach (lane_queue[lane]) lane_queue[lane].delete();
      // A take presented in the first cycle after reset is not granted
      rst_n = 1'b0;
      mig.take_valid = 1'b0;
      mig.free_valid = 1'b0;
      repeat ($urandom_range(4, 1)) @(negedge clk);
      fork
        reset_and_rebuild(0);
        begin
          mig.take_valid  = 1'b1;
          mig.take_tenant = 4'd0;
          mig.take_page   = 26'h5;
          check(mig.avail == '0, "avail in the first cycle after reset");
          @(negedge clk);
          mig.take_valid = 1'b0;
        end
      join
      check(!mig.take_done, "take_done for a take before the rebuild");
      check_memory();
    end
  endtask

  task automatic test_random();
    int frame;
    bit granted;
    configure(256);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      set_limits(tenant, $urandom_range(40, 1), (tenant % 5 == 0) ? $urandom_range(8) : 0);
    end
    u_hbm.min_latency   = 2;
    u_hbm.max_latency   = 120;
    u_hbm.stall_percent = 30;
    reset_and_rebuild(3);
    mig.tokens_ok = 16'hFFFF;
    cfg.cfg.free_watermark = 23'(120 + $urandom_range(100));
    cfg.cfg.demote_enable = 1'b1;
    fork
      begin
        for (int step = 0; step < 1500; step++) begin
          int tenant;
          tenant = $urandom_range(NUM_TENANTS - 1);
          if ($urandom_range(99) < 55 || owner.size() == 0) begin
            // Entry writes of takes fail now and then
            bit [27:0] failing;
            failing = table_line(int'(FIRST) + $urandom_range(255));
            if ($urandom_range(49) == 0) u_hbm.fail_writes[failing] = 1;
            take(tenant, 26'($urandom()), frame, granted);
            u_hbm.fail_writes.delete(failing);
          end else begin
            free(pick_owned(-1));
          end
          if ($urandom_range(1) == 0) lane_queue[step%NUM_BANKS].push_back(pick_owned(-1));
        end
      end
      begin
        // The engine model takes offers now and then, and a tenant at its
        // quota waits for a frame until its sweep ends
        int waiting;
        waiting = -1;
        forever begin
          @(negedge clk);
          mig.demote_ready = ($urandom_range(9) == 0);
          mig.tokens_ok[$urandom_range(NUM_TENANTS-1)] = ($urandom_range(3) != 0);
          if (mig.demote_valid) begin
            check(history.exists({10'(mig.demote_frame), mig.demote_page}
                  ) && history[{10'(mig.demote_frame), mig.demote_page}] == int'(mig.demote_tenant),
                  $sformatf(
                  "victim %0d page %h was never granted to tenant %0d",
                  mig.demote_frame,
                  mig.demote_page,
                  mig.demote_tenant
                  ));
          end
          if (waiting >= 0 && (mig.quota_drop[waiting] || (mig.demote_valid && mig.demote_ready
              && int'(mig.demote_tenant) == waiting))) begin
            mig.quota_wait[waiting] = 1'b0;
            waiting = -1;
          end else if (waiting < 0 && $urandom_range(199) == 0) begin
            int tenant;
            tenant = $urandom_range(NUM_TENANTS - 1);
            if (held[tenant] == quota[tenant]) begin
              waiting = tenant;
              mig.quota_wait[tenant] = 1'b1;
            end
          end
        end
      end
    join_any
    disable fork;
    mig.demote_ready = 1'b0;
    mig.quota_wait = '0;
    cfg.cfg.demote_enable = 1'b0;
    u_hbm.fail_writes.delete();
    begin
      int drop_total;
      drop_total = 0;
      foreach (drops[tenant]) drop_total += drops[tenant];
      $display(
          "random: %0d grants, %0d bad frames, %0d faults, %0d offers, %0d drops, %0d in flight at most",
          granted_total, bad.size(), faults, offers.size(), drop_total, u_hbm.max_in_flight);
      check(offers.size() != 0, "no demotion offer in the whole run");
    end
    check_memory();
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    cycle_limit = 400000;
    errors = 0;
    faults = 0;
    avail_early = 0;
    avail_watch = 1'b0;
    granted_total = 0;
    mig.take_valid = 1'b0;
    mig.take_tenant = '0;
    mig.take_page = '0;
    mig.free_valid = 1'b0;
    mig.free_frame = '0;
    mig.free_tenant = '0;
    mig.demote_ready = 1'b0;
    mig.quota_wait = '0;
    mig.tokens_ok = '1;
    foreach (drops[tenant]) drops[tenant] = 0;
    configure(100);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    repeat (3) @(negedge clk);

    case (test_name)
      "grant_free": test_grant_free();
      "reuse": test_reuse();
      "frontier": test_frontier();
      "frontier_free": test_frontier_free();
      "bitmap": test_bitmap(1'b0);
      "bitmap_burst": test_bitmap(1'b1);
      "bitmap_fill": test_bitmap_fill();
      "clock": test_clock();
      "clock_one_line": test_clock_one_line();
      "quota_sweep": test_quota_sweep();
      "quota_victim_wait": test_quota_victim_wait();
      "quota_disable": test_quota_disable();
      "quota_withdraw": test_quota_withdraw();
      "rebuild": test_rebuild();
      "rebuild_free": test_rebuild_free();
      "region_change": test_region_change();
      "avail_limits": test_avail_limits();
      "avail_raise": test_avail_raise();
      "take_error": test_take_error();
      "memory_errors": test_memory_errors();
      "reset_traffic": test_reset_traffic();
      "random": test_random();
      default: begin
        $display("ERROR unknown test %s", test_name);
        errors++;
      end
    endcase

    errors += u_hbm.errors;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
