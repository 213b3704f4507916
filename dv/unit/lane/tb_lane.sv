// Lane testbench: one lane and the remap unit over a sparse memory, with a bank model in front
module tb_lane;
  import akm_pkg::*;
  import tb_mem_pkg::*;

  localparam int unsigned LANE = 1;
  localparam int unsigned TAGS = 1 << LANE_TAG_W;
  localparam bit [21:0] REMAP_BASE = 22'h00400;
  localparam bit [21:0] FRAME_FIRST = 22'h20000;
  localparam bit [22:0] FRAME_COUNT = 23'h00100;

  logic clk;
  logic rst_n;
  longint cycle;
  longint cycle_limit;
  string test_name;
  int errors;

  akm_cfg_if cfg ();
  akm_lane_if bank ();
  akm_remap_if remap_port[NUM_BANKS] ();
  akm_mig_lookup_if mig_lookup ();
  akm_hot_report_if hot ();
  akm_accessed_if accessed ();
  akm_mem_if lane_mem ();
  akm_mem_if walk_mem ();
  akm_fault_if lane_fault ();
  akm_fault_if remap_fault ();
  akm_shootdown_if mig ();

  akm_lane #(
      .BANK_ID(LANE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .bank(bank),
      .remap(remap_port[LANE]),
      .mig(mig_lookup),
      .hot(hot),
      .accessed(accessed),
      .mem(lane_mem),
      .fault(lane_fault)
  );

  akm_remap u_remap (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .lane (remap_port),
      .mig  (mig),
      .mem  (walk_mem),
      .fault(remap_fault)
  );

  tb_mem_model #(
      .SOURCE(LANE)
  ) u_lane_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .mem  (lane_mem)
  );

  tb_mem_model #(
      .SOURCE(4)
  ) u_walk_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .mem  (walk_mem)
  );

  // The other lanes stay quiet
  for (genvar other = 0; other < NUM_BANKS; other++) begin : g_quiet
    if (other != LANE) begin : g_tie
      assign remap_port[other].req_valid = 1'b0;
      assign remap_port[other].req = '0;
    end
  end

  // No page operation is in flight
  assign mig_lookup.hit = 1'b0;
  assign mig_lookup.slot = '0;
  assign mig_lookup.read_dest = 1'b0;
  assign mig_lookup.write_both = 1'b0;
  assign mig_lookup.write_wait = 1'b0;
  assign mig_lookup.dest = '0;

  // Pages of the test with their table entries
  bit [31:0] page_entry[bit [25:0]];
  bit [25:0] pages[$];
  bit page_quiet[bit [25:0]];
  bit frame_used[bit [21:0]];

  // Bias history of pages whose bias changes under traffic
  typedef struct {
    bit bias;
    longint from;
  } bias_version_t;
  bias_version_t bias_versions[bit [25:0]][$];
  longint tag_cycle[TAGS];

  // Reference data per flat line
  bit [DATA_W-1:0] line_data[bit [31:0]];
  int unsigned line_busy[bit [31:0]];

  // Requests in flight, by bank tag
  bit tag_busy[TAGS];
  bit tag_write[TAGS];
  bit [31:0] tag_line[TAGS];
  bit [3:0] tag_tenant[TAGS];
  bit [DATA_W-1:0] tag_data[TAGS];
  bit tag_routed[TAGS];
  int unsigned open_count;

  // Traffic controls
  bit traffic_on;
  int unsigned offer_percent;
  int unsigned write_percent;
  int unsigned open_limit;

  // Counts
  int unsigned issued;
  int unsigned answered;
  int unsigned err_answers;
  int unsigned lookups;
  int unsigned bad_frame_expected;
  int unsigned bad_frame_faults;
  int unsigned hot_expected[string];
  int unsigned hot_seen[string];
  int unsigned frame_expected[bit [21:0]];
  int unsigned frame_seen[bit [21:0]];
  int unsigned log_index;

  // Clock and cycle watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $display("ERROR watchdog: no result after %0d cycles", cycle_limit);
      $fatal(1);
    end
  end

  // Reference routing, typed in from the address map
  function automatic bit entry_in_hbm(input bit [31:0] entry);
    return entry[22];
  endfunction

  function automatic bit frame_usable(input bit [21:0] frame);
    return (frame >= FRAME_FIRST) && (23'(frame) < 23'(FRAME_FIRST) + FRAME_COUNT);
  endfunction

  function automatic bit [37:0] expected_addr(input bit [31:0] line);
    bit [31:0] entry;
    entry = page_entry[line[31:6]];
    if (entry_in_hbm(entry)) begin
      return {4'b0, entry[21:0], line[5:0], 6'b0};
    end
    return {line, 6'b0};
  endfunction

  function automatic int expected_port(input bit [31:0] line);
    bit [31:0] entry;
    entry = page_entry[line[31:6]];
    if (entry_in_hbm(entry)) begin
      return hbm_port(expected_addr(line) [33:0]);
    end
    return ddr_port(expected_addr(line));
  endfunction

  function automatic key_t phys_key(input bit [31:0] line);
    if (entry_in_hbm(page_entry[line[31:6]])) begin
      return hbm_key(expected_addr(line) [33:0]);
    end
    return ddr_key(expected_addr(line));
  endfunction

  function automatic bit walk_fails(input bit [25:0] page);
    return error_key.exists(hbm_key(entry_addr(REMAP_BASE, page)));
  endfunction

  function automatic bit frame_fails(input bit [25:0] page);
    return entry_in_hbm(page_entry[page]) && !frame_usable(page_entry[page][21:0]);
  endfunction

  // A request accepted after a shootdown sees the new bias, an older one either
  function automatic bit bias_allowed(input bit [25:0] page, input longint accepted,
                                      input bit bias);
    int current;
    if (!bias_versions.exists(page)) begin
      return bias == page_entry[page][23];
    end
    current = 0;
    for (int index = 0; index < bias_versions[page].size(); index++) begin
      if (bias_versions[page][index].from <= accepted) begin
        current = index;
      end
    end
    for (int index = current; index < bias_versions[page].size(); index++) begin
      if (bias_versions[page][index].bias == bias) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic string hot_key(input bit [25:0] page, input bit [3:0] tenant);
    return $sformatf("%h/%h", page, tenant);
  endfunction

  // Build a page: table entry and initial contents at its location
  function automatic void add_page(input bit [25:0] page, input bit [31:0] entry);
    page_entry[page] = entry;
    poke_entry(REMAP_BASE, page, entry);
    pages.push_back(page);
    for (int index = 0; index < LINES_PER_PAGE; index++) begin
      bit [31:0] line;
      bit [DATA_W-1:0] data;
      line = {page, 6'(index)};
      for (int word = 0; word < DATA_W / 32; word++) begin
        data[32*word+:32] = $urandom();
      end
      line_data[line] = data;
      if (!frame_fails(page)) begin
        store[phys_key(line)] = data;
      end
    end
  endfunction

  function automatic bit [31:0] make_entry(input int kind);
    bit [31:0] entry;
    entry = '0;
    entry[23] = 1'($urandom());
    entry[27:24] = 4'($urandom());
    case (kind)
      0: entry[22] = 1'b0;
      1: begin
        // Every usable frame holds one page at most
        entry[22] = 1'b1;
        do begin
          entry[21:0] = FRAME_FIRST + 22'($urandom_range(int'(FRAME_COUNT) - 1));
        end while (frame_used.exists(
            entry[21:0]
        ));
        frame_used[entry[21:0]] = 1'b1;
      end
      default: begin
        // Half of the bad frames sit right next to the usable range
        entry[22] = 1'b1;
        case ($urandom_range(
            3
        ))
          0: entry[21:0] = FRAME_FIRST - 22'd1;
          1: entry[21:0] = FRAME_FIRST + 22'(FRAME_COUNT);
          2: entry[21:0] = FRAME_FIRST - 22'($urandom_range(100, 2));
          default: entry[21:0] = FRAME_FIRST + 22'(FRAME_COUNT) + 22'($urandom_range(100, 1));
        endcase
      end
    endcase
    return entry;
  endfunction

  function automatic bit [25:0] fresh_page();
    bit [25:0] page;
    do begin
      page = 26'($urandom());
    end while (page_entry.exists(
        page
    ));
    return page;
  endfunction

  // Bank model: offers one request per cycle, one per line in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      bank.req_valid <= 1'b0;
    end else begin
      logic offer;
      int   tag;

      offer = bank.req_valid;
      if (bank.req_valid && bank.req_ready) begin
        tag = int'(bank.req.tag);
        tag_busy[tag] = 1'b1;
        tag_write[tag] = bank.req.write;
        tag_line[tag] = bank.req.line;
        tag_tenant[tag] = bank.req.tenant;
        tag_data[tag] = bank.req.data;
        tag_routed[tag] = 1'b0;
        tag_cycle[tag] = cycle;
        line_busy[bank.req.line] = 1;
        open_count++;
        issued++;
        if (walk_fails(bank.req.line[31:6])) begin
        end else if (frame_fails(bank.req.line[31:6])) begin
          bad_frame_expected++;
        end else begin
          hot_expected[hot_key(bank.req.line[31:6], bank.req.tenant)]++;
          if (entry_in_hbm(page_entry[bank.req.line[31:6]])) begin
            frame_expected[page_entry[bank.req.line[31:6]][21:0]]++;
          end
        end
        offer = 1'b0;
      end

      if (!offer) begin
        bit [31:0] line;
        bit [25:0] page;
        tag = -1;
        if (traffic_on && (open_count < open_limit) && ($urandom_range(99) < offer_percent)) begin
          page = pages[$urandom_range(pages.size()-1)];
          line = {page, 6'($urandom())};
          if (!line_busy.exists(line) && !page_quiet.exists(page)) begin
            for (int slot = 0; slot < TAGS; slot++) begin
              if (!tag_busy[slot] && (tag < 0)) begin
                tag = slot;
              end
            end
          end
        end
        if (tag >= 0) begin
          bank.req_valid <= 1'b1;
          bank.req.write <= ($urandom_range(99) < write_percent);
          bank.req.line <= line;
          bank.req.tenant <= 4'($urandom());
          bank.req.tag <= LANE_TAG_W'(tag);
          for (int word = 0; word < DATA_W / 32; word++) begin
            bank.req.data[32*word+:32] <= $urandom();
          end
        end else begin
          bank.req_valid <= 1'b0;
        end
      end
    end
  end

  // Answers to the bank
  always @(posedge clk) begin
    if (rst_n && bank.rsp_valid) begin
      int tag;
      bit [31:0] line;
      bit expect_err;

      tag  = int'(bank.rsp.tag);
      line = tag_line[tag];
      if (!tag_busy[tag]) begin
        $display("ERROR answer for idle tag %0d", tag);
        errors++;
      end else begin
        expect_err = walk_fails(line[31:6]) || frame_fails(line[31:6]) ||
            error_key.exists(phys_key(line));
        if (bank.rsp.write != tag_write[tag]) begin
          $display("ERROR tag %0d answered write=%0d", tag, bank.rsp.write);
          errors++;
        end
        if (bank.rsp.err != expect_err) begin
          $display("ERROR line %h answered err=%0d, expected %0d", line, bank.rsp.err, expect_err);
          errors++;
        end
        if (!walk_fails(
                line[31:6]
            ) && !bias_allowed(
                line[31:6], tag_cycle[tag], bank.rsp.bias_dev
            )) begin
          $display("ERROR line %h answered bias %0d, table has %0d", line, bank.rsp.bias_dev,
                   page_entry[line[31:6]][23]);
          errors++;
        end
        if (!bank.rsp.err && !tag_write[tag] && (bank.rsp.data != line_data[line])) begin
          $display("ERROR line %h read wrong data", line);
          errors++;
        end
        if (!bank.rsp.err && tag_write[tag]) begin
          line_data[line] = tag_data[tag];
        end
        if (!expect_err && !tag_routed[tag]) begin
          $display("ERROR line %h answered without a memory access", line);
          errors++;
        end
        if (bank.rsp.err) begin
          err_answers++;
        end
        tag_busy[tag] = 1'b0;
        line_busy.delete(line);
        open_count--;
        answered++;
      end
    end
  end

  // Memory requests of the lane
  always @(posedge clk) begin
    while (log_index < request_log.size()) begin
      request_t request;
      int tag;
      bit [31:0] line;

      request = request_log[log_index];
      log_index++;
      if (request.source != int'(LANE)) begin
        continue;
      end
      tag  = int'(request.tag[LANE_TAG_W-1:0]);
      line = tag_line[tag];
      if (!tag_busy[tag] || tag_routed[tag]) begin
        $display("ERROR memory request with tag %0d that is not waiting for memory", tag);
        errors++;
        continue;
      end
      tag_routed[tag] = 1'b1;
      if ((request.addr != expected_addr(
              line
          )) || (int'(request.port) != expected_port(
              line
          ))) begin
        $display("ERROR line %h went to port %0d address %h, expected port %0d address %h", line,
                 request.port, request.addr, expected_port(line), expected_addr(line));
        errors++;
      end
      if ((request.write != tag_write[tag]) || (request.strb != '1) || !bias_allowed(
              line[31:6], tag_cycle[tag], request.tag[LANE_TAG_W]
          )) begin
        $display("ERROR line %h request fields wrong", line);
        errors++;
      end
      if (walk_fails(line[31:6]) || frame_fails(line[31:6])) begin
        $display("ERROR line %h reached memory although its access fails", line);
        errors++;
      end
    end
  end

  // Reports, faults and lookups
  always @(posedge clk) begin
    if (rst_n) begin
      if (hot.valid) begin
        hot_seen[hot_key(hot.page, hot.tenant)]++;
      end
      if (accessed.valid) begin
        frame_seen[accessed.frame]++;
      end
      if (lane_fault.valid) begin
        bad_frame_faults++;
        if ((lane_fault.fault.kind != FLT_BAD_FRAME)
            || (lane_fault.fault.source != FSRC_LANE0 + FAULT_SRC_W'(LANE))
            || !page_entry.exists(
                lane_fault.fault.line[31:6]
            ) || !frame_fails(
                lane_fault.fault.line[31:6]
            )) begin
          $display("ERROR lane fault kind %0d source %0d line %h", lane_fault.fault.kind,
                   lane_fault.fault.source, lane_fault.fault.line);
          errors++;
        end
      end
      if (remap_fault.valid && !walk_fails(remap_fault.fault.line[31:6])) begin
        $display("ERROR walk fault for line %h whose table reads fine", remap_fault.fault.line);
        errors++;
      end
      if (remap_port[LANE].req_valid && remap_port[LANE].req_ready) begin
        lookups++;
      end
    end
  end

  // Helpers
  task automatic drain(input int unsigned limit);
    int unsigned waited;
    traffic_on = 1'b0;
    waited = 0;
    while ((open_count != 0) || bank.req_valid) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $display("ERROR %0d requests still open after %0d cycles", open_count, limit);
        errors++;
        return;
      end
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic quiesce(input bit [25:0] page);
    bit busy;
    page_quiet[page] = 1'b1;
    do begin
      @(posedge clk);
      busy = bank.req_valid && (bank.req.line[31:6] == page);
      for (int tag = 0; tag < TAGS; tag++) begin
        if (tag_busy[tag] && (tag_line[tag][31:6] == page)) begin
          busy = 1'b1;
        end
      end
    end while (busy);
  endtask

  // Move a page to a new place: copy its lines, change the entry, shoot it down
  task automatic move_page(input bit [25:0] page, input bit [31:0] entry);
    quiesce(page);
    if (entry_in_hbm(page_entry[page])) begin
      frame_used.delete(page_entry[page][21:0]);
    end
    page_entry[page] = entry;
    for (int index = 0; index < LINES_PER_PAGE; index++) begin
      bit [31:0] line;
      line = {page, 6'(index)};
      store[phys_key(line)] = line_data[line];
    end
    poke_entry(REMAP_BASE, page, entry);
    mig.shoot_valid <= 1'b1;
    mig.shoot_page  <= page;
    @(posedge clk);
    while (!mig.shoot_ready) @(posedge clk);
    mig.shoot_valid <= 1'b0;
    @(posedge clk);
    page_quiet.delete(page);
  endtask

  task automatic check_reports();
    foreach (hot_expected[key]) begin
      if (!hot_seen.exists(key) || (hot_seen[key] != hot_expected[key])) begin
        $display("ERROR hotness reports for %s: %0d, expected %0d", key, hot_seen.exists(key
                 ) ? hot_seen[key] : 0, hot_expected[key]);
        errors++;
      end
    end
    foreach (hot_seen[key]) begin
      if (!hot_expected.exists(key)) begin
        $display("ERROR unexpected hotness report %s", key);
        errors++;
      end
    end
    foreach (frame_expected[frame]) begin
      if (!frame_seen.exists(frame) || (frame_seen[frame] != frame_expected[frame])) begin
        $display("ERROR accessed reports for frame %h: %0d, expected %0d", frame,
                 frame_seen.exists(frame) ? frame_seen[frame] : 0, frame_expected[frame]);
        errors++;
      end
    end
    foreach (frame_seen[frame]) begin
      if (!frame_expected.exists(frame)) begin
        $display("ERROR unexpected accessed report for frame %h", frame);
        errors++;
      end
    end
    if (bad_frame_faults != bad_frame_expected) begin
      $display("ERROR %0d bad-frame faults for %0d bad-frame accesses", bad_frame_faults,
               bad_frame_expected);
      errors++;
    end
  endtask

  task automatic run_traffic(input int unsigned length);
    traffic_on = 1'b1;
    repeat (length) @(posedge clk);
    drain(20000);
  endtask

  // Tests
  task automatic test_routing();
    for (int index = 0; index < 12; index++) begin
      add_page(fresh_page(), make_entry(index % 2));
    end
    run_traffic(6000);
    $display("routing: %0d requests over %0d pages, %0d lookups", issued, pages.size(), lookups);
    if (lookups != pages.size()) begin
      $display("ERROR %0d pages took %0d lookups; the translation buffer should keep them all",
               pages.size(), lookups);
      errors++;
    end
  endtask

  task automatic test_tlb_thrash();
    for (int index = 0; index < 48; index++) begin
      add_page(fresh_page(), make_entry(index % 2));
    end
    run_traffic(8000);
    $display("tlb_thrash: %0d requests over %0d pages, %0d lookups", issued, pages.size(), lookups);
  endtask

  task automatic test_errors();
    bit [25:0] page;
    for (int index = 0; index < 24; index++) begin
      page = fresh_page();
      add_page(page, make_entry(index % 3));
      if (index % 4 == 3) begin
        error_key[hbm_key(entry_addr(REMAP_BASE, page))] = 1'b1;
      end
    end
    for (int index = 0; index < 200; index++) begin
      page = pages[$urandom_range(pages.size()-1)];
      if (!frame_fails(page)) begin
        error_key[phys_key({page, 6'($urandom())})] = 1'b1;
      end
    end
    run_traffic(8000);
    $display("errors: %0d requests, %0d error answers, %0d bad-frame faults", issued, err_answers,
             bad_frame_faults);
    if ((err_answers == 0) || (bad_frame_faults == 0)) begin
      $display("ERROR the test made no failing access");
      errors++;
    end
  endtask

  task automatic test_shootdown();
    bit [25:0] page;
    for (int index = 0; index < 12; index++) begin
      add_page(fresh_page(), make_entry(index % 2));
    end
    traffic_on = 1'b1;
    for (int round = 0; round < 30; round++) begin
      repeat ($urandom_range(200, 20)) @(posedge clk);
      page = pages[$urandom_range(pages.size()-1)];
      move_page(page, make_entry(int'(!entry_in_hbm(page_entry[page]))));
    end
    drain(20000);
    $display("shootdown: %0d requests, 30 pages moved, %0d lookups", issued, lookups);
  endtask

  // Flip the bias of pages under traffic, with walks in flight
  task automatic test_bias_race();
    bit [25:0] page;
    bias_version_t version;
    min_latency = 60;
    max_latency = 160;
    for (int index = 0; index < 20; index++) begin
      page = fresh_page();
      add_page(page, make_entry(index % 2));
      version.bias = page_entry[page][23];
      version.from = 0;
      bias_versions[page] = {version};
    end
    traffic_on = 1'b1;
    for (int round = 0; round < 400; round++) begin
      repeat ($urandom_range(30, 1)) @(posedge clk);
      page = pages[$urandom_range(pages.size()-1)];
      page_entry[page][23] = !page_entry[page][23];
      poke_entry(REMAP_BASE, page, page_entry[page]);
      mig.shoot_valid <= 1'b1;
      mig.shoot_page  <= page;
      @(posedge clk);
      while (!mig.shoot_ready) @(posedge clk);
      version.bias = page_entry[page][23];
      version.from = cycle + 1;
      bias_versions[page].push_back(version);
      mig.shoot_valid <= 1'b0;
      @(posedge clk);
    end
    drain(20000);
    $display("bias_race: %0d requests, 400 bias flips, %0d lookups", issued, lookups);
  endtask

  task automatic test_reset();
    for (int index = 0; index < 20; index++) begin
      add_page(fresh_page(), make_entry(index % 2));
    end
    for (int round = 0; round < 4; round++) begin
      traffic_on = 1'b1;
      repeat ($urandom_range(3000, 500)) @(posedge clk);

      // Writes in flight may or may not have landed, so take memory as it is
      rst_n <= 1'b0;
      repeat ($urandom_range(3, 1)) @(posedge clk);
      for (int tag = 0; tag < TAGS; tag++) begin
        if (tag_busy[tag]) begin
          line_data[tag_line[tag]] = peek(phys_key(tag_line[tag]));
          tag_busy[tag] = 1'b0;
        end
      end
      line_busy.delete();
      open_count = 0;
      hot_expected.delete();
      hot_seen.delete();
      frame_expected.delete();
      frame_seen.delete();
      bad_frame_expected = 0;
      bad_frame_faults = 0;
      log_index = request_log.size();
      rst_n <= 1'b1;

      // The bank offers a request in the first cycle after reset
      repeat ($urandom_range(2000, 500)) @(posedge clk);
      drain(20000);
      check_reports();
    end
    $display("reset: %0d requests answered across four resets", answered);
  endtask

  task automatic test_random();
    bit [25:0] page;
    stall_percent = 30;
    min_latency   = 5;
    max_latency   = 150;
    for (int index = 0; index < 30; index++) begin
      page = fresh_page();
      add_page(page, make_entry((index % 7 == 6) ? 2 : index % 2));
      if (index % 10 == 9) begin
        error_key[hbm_key(entry_addr(REMAP_BASE, page))] = 1'b1;
      end
    end
    traffic_on = 1'b1;
    for (int round = 0; round < 20; round++) begin
      repeat ($urandom_range(600, 50)) @(posedge clk);
      page = pages[$urandom_range(pages.size()-1)];
      if (!walk_fails(page)) begin
        move_page(page, make_entry($urandom_range(2)));
      end
    end
    drain(20000);
    $display("random: %0d requests, %0d error answers, %0d lookups", issued, err_answers, lookups);
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    cycle_limit = 200000;
    void'($value$plusargs("CYCLE_LIMIT=%d", cycle_limit));
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    reset_all();

    cfg.cfg = '0;
    cfg.cfg.traffic_enable = 1'b1;
    cfg.cfg.remap_base = REMAP_BASE;
    cfg.cfg.frame_first = FRAME_FIRST;
    cfg.cfg.frame_count = FRAME_COUNT;
    mig.write_valid = 1'b0;
    mig.write_page = '0;
    mig.write_entry = '0;
    mig.shoot_valid = 1'b0;
    mig.shoot_page = '0;
    traffic_on = 1'b0;
    offer_percent = 70;
    write_percent = 40;
    open_limit = 64;
    min_latency = 20;
    max_latency = 80;
    stall_percent = 10;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "routing": test_routing();
      "tlb_thrash": test_tlb_thrash();
      "errors": test_errors();
      "shootdown": test_shootdown();
      "bias_race": test_bias_race();
      "reset": test_reset();
      "random": test_random();
      default: begin
        $display("ERROR unknown test %s", test_name);
        errors++;
      end
    endcase

    check_reports();
    errors += u_lane_mem.errors + u_walk_mem.errors;
    if (answered == 0) begin
      $display("ERROR no request was answered");
      errors++;
    end
    if (errors == 0) begin
      $display("%s finished after %0d cycles, %0d requests", test_name, cycle, answered);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
