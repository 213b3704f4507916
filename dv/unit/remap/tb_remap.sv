// Remap unit testbench: four lanes of lookups against a reference page table
module tb_remap;
  import akm_pkg::*;
  import akm_lane_pkg::*;
  import tb_mem_pkg::*;

  localparam int unsigned SLOTS = 1 << REMAP_TAG_W;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  localparam bit [21:0] REMAP_BASE = 22'h00400;

  typedef struct {
    bit [31:0] entry;
    longint from;
  } version_t;

  logic clk;
  logic rst_n;
  longint cycle;
  longint cycle_limit;
  string test_name;
  int errors;

  akm_cfg_if cfg ();
  akm_remap_if lane_port[NUM_BANKS] ();
  akm_shootdown_if mig ();
  akm_mem_if mem ();
  akm_fault_if fault ();
  akm_remap_order_if order ();

  assign order.reads_out = 1'b0;

  akm_remap dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .lane (lane_port),
      .mig  (mig),
      .order(order),
      .mem  (mem),
      .fault(fault)
  );

  tb_mem_model #(
      .SOURCE(4)
  ) u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .mem  (mem)
  );

  // Reference table: every version of every page, newest last
  version_t versions[bit [25:0]][$];

  // Lookup traffic
  bit [25:0] lane_list[NUM_BANKS][$];
  int unsigned lane_limit[NUM_BANKS];
  int unsigned lane_open[NUM_BANKS];
  bit slot_busy[NUM_BANKS][SLOTS];
  bit [25:0] slot_page[NUM_BANKS][SLOTS];
  longint slot_cycle[NUM_BANKS][SLOTS];
  bit random_pages;
  bit [25:0] page_pool[$];

  // Results
  int unsigned answers;
  int unsigned answer_errs;
  int unsigned fast_answers;
  int unsigned faults;
  int unsigned fast_limit;
  int unsigned write_dones;
  bit [25:0] trace_page;
  bit trace_on;
  bit write_done_seen;
  bit write_err_seen;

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

  // Table line of a page and whether walks of it fail
  function automatic bit line_fails(input bit [25:0] page);
    return error_key.exists(hbm_key(entry_addr(REMAP_BASE, page)));
  endfunction

  function automatic void set_line_error(input bit [25:0] page, input bit fail);
    if (fail) begin
      error_key[hbm_key(entry_addr(REMAP_BASE, page))] = 1'b1;
    end else begin
      error_key.delete(hbm_key(entry_addr(REMAP_BASE, page)));
    end
  endfunction

  function automatic int unsigned table_reads(input bit [25:0] page);
    key_t key;
    key = hbm_key(entry_addr(REMAP_BASE, page));
    return read_count.exists(key) ? read_count[key] : 0;
  endfunction

  function automatic bit [31:0] random_entry();
    bit [31:0] entry;
    entry = '0;
    if ($urandom_range(3) != 0) begin
      entry[21:0] = 22'($urandom());
      entry[22] = 1'($urandom());
      entry[23] = 1'($urandom());
      entry[27:24] = 4'($urandom());
    end
    return entry;
  endfunction

  // Set the table entry of a page before any lookup of it
  function automatic void define_page(input bit [25:0] page, input bit [31:0] entry);
    version_t version;
    poke_entry(REMAP_BASE, page, entry);
    version.entry  = entry;
    version.from   = 0;
    versions[page] = {version};
  endfunction

  function automatic void add_version(input bit [25:0] page, input bit [31:0] entry);
    version_t version;
    if (!versions.exists(page)) begin
      version.entry  = '0;
      version.from   = 0;
      versions[page] = {version};
    end
    version.entry = entry;
    version.from  = NEVER;
    versions[page].push_back(version);
    if (trace_on && (page == trace_page)) begin
      $display("trace %0d: new entry %h", cycle, entry);
    end
  endfunction

  // An answer may carry the version current at the lookup or any later one
  function automatic void check_answer(input int lane, input akm_remap_rsp_t rsp);
    bit [25:0] page;
    longint opened;
    int current;
    bit found;

    if (!slot_busy[lane][rsp.tag]) begin
      $display("ERROR lane %0d: answer for idle tag %0d", lane, rsp.tag);
      errors++;
      return;
    end
    page   = slot_page[lane][rsp.tag];
    opened = slot_cycle[lane][rsp.tag];
    if (trace_on && (page == trace_page)) begin
      $display("trace %0d: lane %0d tag %0d opened %0d answered err %0d entry %h", cycle, lane,
               rsp.tag, opened, rsp.err, rsp.entry);
    end
    slot_busy[lane][rsp.tag] = 1'b0;
    lane_open[lane]--;
    answers++;
    if (cycle - opened < longint'(fast_limit)) begin
      fast_answers++;
    end

    if (rsp.err) begin
      answer_errs++;
      if (!line_fails(page)) begin
        $display("ERROR lane %0d: error answer for page %h whose table line reads fine", lane,
                 page);
        errors++;
      end
      return;
    end
    if (line_fails(page)) begin
      $display("ERROR lane %0d: page %h answered although its table line fails", lane, page);
      errors++;
      return;
    end

    if (!versions.exists(page)) begin
      if (rsp.entry != '0) begin
        $display("ERROR lane %0d: page %h answered %h, table holds zero", lane, page, rsp.entry);
        errors++;
      end
      return;
    end
    current = 0;
    for (int index = 0; index < versions[page].size(); index++) begin
      if (versions[page][index].from <= opened) begin
        current = index;
      end
    end
    found = 1'b0;
    for (int index = current; index < versions[page].size(); index++) begin
      if (versions[page][index].entry == rsp.entry) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      $display(
          "ERROR lane %0d: page %h answered %h, expected %h (lookup at cycle %0d, table holds %h)",
          lane, page, rsp.entry, versions[page][current].entry, opened, peek_entry(REMAP_BASE, page
          ));
      errors++;
    end
  endfunction

  // Lane drivers
  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_lane
    always @(posedge clk) begin
      if (!rst_n) begin
        lane_port[lane].req_valid <= 1'b0;
      end else begin
        logic offer;
        int   tag;

        if (lane_port[lane].rsp_valid) begin
          check_answer(lane, lane_port[lane].rsp);
        end

        offer = lane_port[lane].req_valid;
        if (lane_port[lane].req_valid && lane_port[lane].req_ready) begin
          tag = int'(lane_port[lane].req.tag);
          slot_busy[lane][tag] = 1'b1;
          slot_page[lane][tag] = lane_port[lane].req.page;
          slot_cycle[lane][tag] = cycle;
          lane_open[lane]++;
          offer = 1'b0;
        end

        if (!offer) begin
          tag = -1;
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (!slot_busy[lane][slot] && (tag < 0)) begin
              tag = slot;
            end
          end
          if ((tag >= 0) && (lane_open[lane] < lane_limit[lane])
              && (random_pages || (lane_list[lane].size() != 0))) begin
            lane_port[lane].req_valid <= 1'b1;
            lane_port[lane].req.tag   <= REMAP_TAG_W'(tag);
            if (random_pages) begin
              lane_port[lane].req.page <= page_pool[$urandom_range(page_pool.size()-1)];
            end else begin
              lane_port[lane].req.page <= lane_list[lane].pop_front();
            end
          end else begin
            lane_port[lane].req_valid <= 1'b0;
          end
        end
      end
    end
  end

  // Fault monitor
  always @(posedge clk) begin
    if (rst_n && fault.valid) begin
      faults++;
      if ((fault.fault.kind != FLT_WALK_ERR) || (fault.fault.source != FSRC_REMAP) || !line_fails(
              fault.fault.line[31:6]
          )) begin
        $display("ERROR fault %0d source %0d line %h is not a walk error of a failing line",
                 fault.fault.kind, fault.fault.source, fault.fault.line);
        errors++;
      end
    end
    if (rst_n && mig.write_done) begin
      write_dones++;
      write_done_seen = 1'b1;
      write_err_seen  = mig.write_err;
    end
  end

  // Waits on one table line, counted to show that a test reaches them
  int unsigned write_wait_cycles;
  int unsigned walk_wait_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_walker.write_held && dut.u_walker.write_blocked) begin
        write_wait_cycles++;
      end
      for (int walk = 0; walk < WALKS; walk++) begin
        if ((dut.u_walker.walk_state[walk] == WALK_SEND) && dut.u_walker.write_busy
            && (dut.u_walker.walk_line[walk] == dut.u_walker.write_line)) begin
          walk_wait_cycles++;
        end
      end
    end
  end

  // Migration side
  task automatic shoot(input bit [25:0] page);
    mig.shoot_valid <= 1'b1;
    mig.shoot_page  <= page;
    @(posedge clk);
    while (!mig.shoot_ready) @(posedge clk);
    if (versions.exists(page)) begin
      for (int index = 0; index < versions[page].size(); index++) begin
        if (versions[page][index].from == NEVER) begin
          versions[page][index].from = cycle + 1;
        end
      end
    end
    // Keep valid low for a cycle between shootdowns. Back-to-back calls lost
    // the second pulse in our simulator version.
    mig.shoot_valid <= 1'b0;
    @(posedge clk);
    if (trace_on && (page == trace_page)) begin
      $display("trace %0d: shootdown", cycle);
    end
  endtask

  task automatic change_in_memory(input bit [25:0] page, input bit [31:0] entry);
    add_version(page, entry);
    poke_entry(REMAP_BASE, page, entry);
    shoot(page);
  endtask

  task automatic table_write(input bit [25:0] page, input bit [31:0] entry, output bit failed);
    bit [DATA_W-1:0] line_old;
    bit [DATA_W-1:0] line_new;
    bit [33:0] addr;
    bit fails;

    addr = entry_addr(REMAP_BASE, page);
    line_old = peek(hbm_key(addr));
    fails = line_fails(page) || write_error_key.exists(hbm_key(addr));
    if (!fails) begin
      add_version(page, entry);
    end
    write_done_seen = 1'b0;
    mig.write_valid <= 1'b1;
    mig.write_page  <= page;
    mig.write_entry <= entry;
    @(posedge clk);
    while (!mig.write_ready) @(posedge clk);
    mig.write_valid <= 1'b0;
    while (!write_done_seen) @(posedge clk);
    failed   = write_err_seen;
    line_new = peek(hbm_key(addr));
    if (!fails) begin
      line_old[32*addr[5:2]+:32] = entry;
    end
    if (failed != fails) begin
      $display("ERROR table write of page %h: write_err %0d, expected %0d", page, failed, fails);
      errors++;
    end
    if (line_new != line_old) begin
      $display("ERROR table write of page %h changed the wrong bytes", page);
      errors++;
    end
    if (!fails) begin
      shoot(page);
    end
  endtask

  // Helpers
  task automatic wait_idle(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((lane_open[0] + lane_open[1] + lane_open[2] + lane_open[3] != 0)
        || (lane_list[0].size() + lane_list[1].size() + lane_list[2].size()
            + lane_list[3].size() != 0)
        || lane_port[0].req_valid || lane_port[1].req_valid || lane_port[2].req_valid
        || lane_port[3].req_valid) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $display("ERROR lookups still open after %0d cycles", limit);
        errors++;
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      lane_open[lane] = 0;
      lane_list[lane] = {};
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_busy[lane][slot] = 1'b0;
      end
    end
    rst_n <= 1'b1;
  endtask

  function automatic void shuffle_into_lanes(input bit [25:0] pages[$]);
    pages.shuffle();
    foreach (pages[index]) begin
      lane_list[index%NUM_BANKS].push_back(pages[index]);
    end
  endfunction

  function automatic void set_limits(input int unsigned limit);
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      lane_limit[lane] = limit;
    end
  endfunction

  function automatic bit [25:0] random_page();
    return 26'($urandom());
  endfunction

  // Tests
  task automatic test_hit_rate();
    bit [25:0] pages[$];
    bit seen[bit [25:0]];
    int unsigned reads_before;
    int unsigned pass_reads;
    real rate;

    while (pages.size() < 2048) begin
      bit [25:0] page;
      page = random_page();
      if (!seen.exists(page)) begin
        seen[page] = 1'b1;
        pages.push_back(page);
        define_page(page, random_entry());
      end
    end

    // First pass at full rate
    set_limits(SLOTS);
    shuffle_into_lanes(pages);
    wait_idle(200000);

    // Second pass one lookup per lane at a time, so a fast answer is a hit
    set_limits(1);
    answers = 0;
    fast_answers = 0;
    reads_before = u_mem.reads;
    shuffle_into_lanes(pages);
    wait_idle(200000);
    pass_reads = u_mem.reads - reads_before;
    rate = real'(fast_answers) / real'(answers);
    $display(
        "hit_rate: second pass %0d lookups, %0d answered within %0d cycles (%.2f%%), %0d table reads",
        answers, fast_answers, fast_limit, 100.0 * rate, pass_reads);
    if (answers != 2048) begin
      $display("ERROR second pass answered %0d of 2048 lookups", answers);
      errors++;
    end
    if ((rate < 0.90) || (real'(pass_reads) > 0.10 * 2048.0)) begin
      $display("ERROR second pass hit rate below 90%%");
      errors++;
    end
  endtask

  task automatic test_walk_merge();
    bit [25:0] base_page;
    bit [25:0] pages[$];
    int unsigned reads_before;

    min_latency = 150;
    max_latency = 200;
    for (int round = 0; round < 4; round++) begin
      base_page = random_page() & ~26'hF;
      pages = {};
      for (int index = 0; index < 16; index++) begin
        define_page(base_page + 26'(index), random_entry());
      end
      for (int repeat_count = 0; repeat_count < 4; repeat_count++) begin
        for (int index = 0; index < 16; index++) begin
          pages.push_back(base_page + 26'(index));
        end
      end

      // Every lane looks up every page of the line, all while the walk is out
      set_limits(SLOTS);
      reads_before = u_mem.reads;
      shuffle_into_lanes(pages);
      wait_idle(10000);
      if (table_reads(base_page) != 1) begin
        $display("ERROR %0d lookups of one table line caused %0d reads", pages.size(), table_reads(
                 base_page));
        errors++;
      end else begin
        $display("walk_merge: %0d lookups of table line %h, 1 memory read", pages.size(),
                 base_page >> 4);
      end

      // The whole line was installed, so a second round reads nothing
      shuffle_into_lanes(pages);
      wait_idle(10000);
      if (u_mem.reads != reads_before + 1) begin
        $display("ERROR second round over an installed line read memory %0d times",
                 u_mem.reads - reads_before - 1);
        errors++;
      end
    end
  endtask

  task automatic test_shootdown_race();
    bit [25:0] page;
    bit [25:0] pages[$];
    bit failed;
    int unsigned reads_before;

    min_latency = 80;
    max_latency = 160;
    set_limits(SLOTS);
    for (int round = 0; round < 24; round++) begin
      page = random_page();
      define_page(page, random_entry());

      // A walk of the page goes out, then the entry changes under it
      reads_before = u_mem.reads;
      lane_list[round%NUM_BANKS].push_back(page);
      while (u_mem.reads == reads_before) @(posedge clk);
      repeat ($urandom_range(40, 1)) @(posedge clk);
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        lane_list[lane].push_back(page);
      end
      if (round % 2 == 0) begin
        change_in_memory(page, random_entry() | 32'h0040_0000);
      end else begin
        table_write(page, random_entry() | 32'h0080_0000, failed);
      end

      // Lookups after the shootdown must see the new entry
      repeat ($urandom_range(20)) @(posedge clk);
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        lane_list[lane].push_back(page);
        lane_list[lane].push_back(page ^ 26'h1);
      end
      wait_idle(20000);
      pages.push_back(page);
    end

    // Once everything settled, every page answers its newest entry
    shuffle_into_lanes(pages);
    wait_idle(20000);
  endtask

  task automatic test_walk_error();
    bit [25:0] pages[$];
    bit [25:0] page;
    int unsigned faults_before;
    int unsigned error_answers_before;

    min_latency = 20;
    max_latency = 80;
    set_limits(SLOTS);
    for (int index = 0; index < 64; index++) begin
      page = random_page();
      define_page(page, random_entry());
      set_line_error(page, index % 2 == 0);
      pages.push_back(page);
      pages.push_back(page);
    end

    faults_before = faults;
    error_answers_before = u_mem.error_answers;
    shuffle_into_lanes(pages);
    wait_idle(20000);
    repeat (4) @(posedge clk);
    if (faults - faults_before != u_mem.error_answers - error_answers_before) begin
      $display("ERROR %0d walk faults for %0d failed walks", faults - faults_before,
               u_mem.error_answers - error_answers_before);
      errors++;
    end
    if (answer_errs == 0) begin
      $display("ERROR no lookup answered with an error");
      errors++;
    end

    // Errors are not kept: once the table reads fine, the pages answer
    foreach (pages[index]) begin
      set_line_error(pages[index], 1'b0);
    end
    shuffle_into_lanes(pages);
    wait_idle(20000);
    $display("walk_error: %0d error answers, %0d faults", answer_errs, faults);
  endtask

  task automatic test_table_write();
    bit [25:0] page;
    bit failed;
    int unsigned failures;

    min_latency = 10;
    max_latency = 120;
    set_limits(SLOTS);
    for (int index = 0; index < 300; index++) begin
      page_pool.push_back(random_page());
    end
    random_pages = 1'b1;
    failures = 0;
    for (int index = 0; index < 60; index++) begin
      page = page_pool[$urandom_range(page_pool.size()-1)];
      if ($urandom_range(9) == 0) begin
        write_error_key[hbm_key(entry_addr(REMAP_BASE, page))] = 1'b1;
      end
      table_write(page, random_entry(), failed);
      if (failed) failures++;
      write_error_key.delete(hbm_key(entry_addr(REMAP_BASE, page)));
      repeat ($urandom_range(30)) @(posedge clk);
    end
    random_pages = 1'b0;
    wait_idle(20000);
    $display("table_write: %0d writes, %0d answered with an error", write_dones, failures);
    if (write_dones != 60) begin
      $display("ERROR %0d write_done pulses for 60 writes", write_dones);
      errors++;
    end
  endtask

  // Table writes and walks of one table line back to back. Every round uses a
  // fresh line, so the first lookups of it walk.
  task automatic test_table_line_race();
    bit [25:0] base_page;
    bit [25:0] pages[$];
    bit failed;
    int unsigned writes_before;

    min_latency = 20;
    max_latency = 90;
    set_limits(SLOTS);
    writes_before = write_dones;
    for (int round = 0; round < 48; round++) begin
      base_page = random_page() & ~26'hF;
      for (int index = 0; index < 16; index++) begin
        define_page(base_page + 26'(index), random_entry());
      end

      fork
        begin
          repeat ($urandom_range(24)) @(posedge clk);
          for (int count = 0; count < 3; count++) begin
            table_write(base_page + 26'($urandom_range(15)), random_entry(), failed);
          end
        end
        begin
          for (int step = 0; step < 8; step++) begin
            for (int lane = 0; lane < NUM_BANKS; lane++) begin
              lane_list[lane].push_back(base_page + 26'($urandom_range(15)));
            end
            repeat ($urandom_range(30)) @(posedge clk);
          end
        end
      join
      wait_idle(20000);

      // Settled: every page of the line answers its newest entry
      pages = {};
      for (int index = 0; index < 16; index++) begin
        pages.push_back(base_page + 26'(index));
      end
      shuffle_into_lanes(pages);
      wait_idle(20000);
    end

    $display("table_line_race: %0d table writes, %0d cycles of a write held behind a walk read,",
             write_dones - writes_before, write_wait_cycles);
    $display("table_line_race: %0d cycles of a walk held behind a table write", walk_wait_cycles);
    if (write_dones - writes_before != 48 * 3) begin
      $display("ERROR %0d write_done pulses for %0d writes", write_dones - writes_before, 48 * 3);
      errors++;
    end
    if ((write_wait_cycles == 0) || (walk_wait_cycles == 0)) begin
      $display("ERROR the rounds never held a write behind a read or a walk behind a write");
      errors++;
    end
  endtask

  task automatic run_random(input int unsigned length);
    bit [25:0] page;
    bit failed;
    longint stop;

    stop = cycle + longint'(length);
    while (cycle < stop) begin
      case ($urandom_range(
          9
      ))
        0: change_in_memory(page_pool[$urandom_range(page_pool.size()-1)], random_entry());
        1: begin
          page = page_pool[$urandom_range(page_pool.size()-1)];
          if (!line_fails(page)) begin
            table_write(page, random_entry(), failed);
          end
        end
        2: shoot(page_pool[$urandom_range(page_pool.size()-1)]);
        default: repeat ($urandom_range(40)) @(posedge clk);
      endcase
    end
  endtask

  task automatic test_random();
    bit [25:0] page;

    min_latency   = 5;
    max_latency   = 150;
    stall_percent = 30;
    set_limits(SLOTS);
    for (int index = 0; index < 400; index++) begin
      page = random_page();
      if (index % 5 == 0) begin
        page = page_pool[0] ^ 26'(index % 16);
      end
      page_pool.push_back(page);
      if (!versions.exists(page)) begin
        define_page(page, random_entry());
      end
      if (index % 37 == 0) begin
        set_line_error(page, 1'b1);
      end
    end
    random_pages = 1'b1;
    run_random(30000);
    random_pages = 1'b0;
    wait_idle(20000);
    $display("random: %0d answers, %0d error answers, %0d faults", answers, answer_errs, faults);
  endtask

  // The random mix with noise on the answer channel between answers
  task automatic test_idle_noise();
    idle_noise = 1'b1;
    test_random();
    idle_noise = 1'b0;
  endtask

  // Whole-line walks with noise on the answer channel, so that the cycles in
  // which a line is installed see random idle payload
  task automatic test_walk_merge_noise();
    idle_noise = 1'b1;
    test_walk_merge();
    idle_noise = 1'b0;
  endtask

  // Whole lines looked up in a shuffled stream, so that a walk is often
  // opened again for a new line while the line it answered is still being
  // installed. The second pass hits every installed entry.
  task automatic test_walk_reuse();
    bit [25:0] base_page;
    bit [25:0] pages[$];

    min_latency = 20;
    max_latency = 80;
    set_limits(SLOTS);
    for (int round = 0; round < 8; round++) begin
      pages = {};
      for (int line = 0; line < 24; line++) begin
        base_page = random_page() & ~26'hF;
        for (int index = 0; index < 16; index++) begin
          define_page(base_page + 26'(index), random_entry());
          pages.push_back(base_page + 26'(index));
        end
      end
      shuffle_into_lanes(pages);
      wait_idle(20000);
      shuffle_into_lanes(pages);
      wait_idle(20000);
    end
  endtask

  task automatic test_reset();
    bit [25:0] page;

    min_latency = 5;
    max_latency = 100;
    set_limits(SLOTS);
    for (int index = 0; index < 200; index++) begin
      page = random_page();
      page_pool.push_back(page);
      define_page(page, random_entry());
    end
    for (int round = 0; round < 4; round++) begin
      random_pages = 1'b1;
      run_random(2000 + $urandom_range(2000));
      apply_reset($urandom_range(3, 1));
      // Lookups are offered in the first cycle after reset
      run_random(3000);
      random_pages = 1'b0;
      wait_idle(20000);
    end
    $display("reset: %0d answers after four resets", answers);
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    write_wait_cycles = 0;
    walk_wait_cycles = 0;
    cycle_limit = 400000;
    fast_limit = 20;
    random_pages = 1'b0;
    void'($value$plusargs("CYCLE_LIMIT=%d", cycle_limit));
    trace_on = $value$plusargs("TRACE_PAGE=%h", trace_page);
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    reset_all();
    set_limits(SLOTS);

    cfg.cfg = '0;
    cfg.cfg.traffic_enable = 1'b1;
    cfg.cfg.remap_base = REMAP_BASE;
    cfg.cfg.frame_first = RESET_FRAME_FIRST;
    cfg.cfg.frame_count = RESET_FRAME_COUNT;
    mig.write_valid = 1'b0;
    mig.write_page = '0;
    mig.write_entry = '0;
    mig.shoot_valid = 1'b0;
    mig.shoot_page = '0;
    min_latency = 30;
    max_latency = 60;
    stall_percent = 10;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "hit_rate": test_hit_rate();
      "walk_merge": test_walk_merge();
      "shootdown_race": test_shootdown_race();
      "walk_error": test_walk_error();
      "table_write": test_table_write();
      "table_line_race": test_table_line_race();
      "random": test_random();
      "reset": test_reset();
      "idle_noise": test_idle_noise();
      "walk_merge_noise": test_walk_merge_noise();
      "walk_reuse": test_walk_reuse();
      default: begin
        $display("ERROR unknown test %s", test_name);
        errors++;
      end
    endcase

    repeat (10) @(posedge clk);
    errors += u_mem.errors;
    if (answers == 0) begin
      $display("ERROR no lookup was answered");
      errors++;
    end
    if (errors == 0) begin
      $display("%s finished after %0d cycles, %0d answers", test_name, cycle, answers);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
