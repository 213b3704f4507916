// Lane testbench: one lane and the remap unit over a sparse memory, with bank and migration engine models
module tb_lane;
  import akm_pkg::*;
  import tb_mem_pkg::*;

  localparam int unsigned LANE = 1;
  localparam int unsigned TAGS = 1 << LANE_TAG_W;
  localparam bit [21:0] REMAP_BASE = 22'h00400;
  localparam bit [21:0] FRAME_FIRST = 22'h20000;
  localparam bit [22:0] FRAME_COUNT = 23'h00100;
  localparam int REPORTS_WAITING = 3;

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

  akm_remap_order_if remap_order ();

  assign remap_order.reads_out = 1'b0;

  akm_remap u_remap (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .lane (remap_port),
      .mig  (mig),
      .order(remap_order),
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

  // Reference data per flat line; a failed write leaves its line unknown
  bit [DATA_W-1:0] line_data[bit [31:0]];
  bit line_unknown[bit [31:0]];
  int line_tag_of[bit [31:0]];

  // Requests in flight, by bank tag
  bit tag_busy[TAGS];
  bit tag_write[TAGS];
  bit tag_bias_only[TAGS];
  bit [31:0] tag_line[TAGS];
  bit [3:0] tag_tenant[TAGS];
  bit [DATA_W-1:0] tag_data[TAGS];
  int unsigned open_count;

  // What the last lookup of each request promised: the memory accesses still
  // to come, those out at memory, failure and completion report
  typedef struct {
    bit [37:0] addr;
    int port;
  } access_t;
  access_t tag_expect[TAGS][$];
  int unsigned tag_out[TAGS];
  bit tag_looked[TAGS];
  bit tag_fail[TAGS];
  bit tag_mem_err[TAGS];
  bit tag_colour[TAGS];
  bit tag_both[TAGS];

  // Traffic controls
  bit traffic_on;
  int unsigned offer_percent;
  int unsigned write_percent;
  int unsigned open_limit;
  int unsigned bias_only_percent;

  // Tenant of a page, where a test fixes it (otherwise random per request)
  bit [3:0] page_tenant[bit [25:0]];

  // Reads offered ahead of the random traffic, with their bias-only flag
  bit [31:0] directed_line[$];
  bit directed_bias_only[$];

  // Tenant share: waits of one tenant's reads from acceptance to memory
  localparam bit [3:0] SHARE_VICTIM = 4'd3;
  localparam bit [3:0] SHARE_FLOOD = 4'd9;
  bit share_watch;
  longint share_waits[$];
  // The bank model of tenant_busy offers no random request of a busy tenant,
  // and the victim's wait counts from its first offer
  bit honor_busy;
  longint tag_offered[TAGS];
  longint offer_cycle;
  longint busy_cycles;
  int unsigned busy_skips;

  // Counts
  int unsigned issued;
  int unsigned answered;
  int unsigned err_answers;
  int unsigned lookups;
  int unsigned lookups_mig;
  int unsigned bad_frame_expected;
  int unsigned bad_frame_faults;
  int unsigned hot_expected[string];
  int unsigned hot_seen[string];
  int unsigned frame_expected[bit [21:0]];
  int unsigned frame_seen[bit [21:0]];
  int unsigned log_index;

  // The allocator's hold on accessed-bit reports: the chance per thousand
  // cycles that a hold of 1 to 200 cycles starts (+ACCESSED_HOLD)
  int unsigned accessed_hold_permille;
  int unsigned accessed_hold_left;
  int unsigned accessed_held_cycles;
  int hbm_ahead;
  int hbm_ahead_max;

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

  function automatic string hot_key(input bit [25:0] page, input bit [3:0] tenant,
                                    input bit in_hbm);
    return $sformatf("%h/%h/%0d", page, tenant, in_hbm);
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

  // Migration engine model: page operations with per-line copy state, the
  // lookup answers of the contract, commits with shootdowns, and epoch flips
  // before a demoted frame is freed
  typedef struct {
    bit busy;
    bit [25:0] page;
    bit [31:0] dest;
    bit [63:0] copied;
    bit [63:0] copying;
    longint due[64];
    bit committing;
  } op_t;

  typedef enum int {
    KIND_MISS,
    KIND_READ_HOME,
    KIND_READ_DEST,
    KIND_WRITE_HOME,
    KIND_WRITE_BOTH,
    KIND_WRITE_WAIT,
    KIND_WAIT_COMMIT,
    KIND_COUNT
  } answer_kind_e;

  op_t ops[MIG_SLOTS];
  int op_slot[bit [25:0]];
  bit [MIG_SLOTS-1:0][63:0] write_open;
  bit mig_on;
  int unsigned mig_percent;
  int unsigned flight_percent;
  int unsigned copy_percent;
  int unsigned copy_min;
  int unsigned copy_max;
  bit shooting;
  bit epoch_value;
  bit flip_wait;
  bit flip_colour;
  longint flip_cycle;
  bit [21:0] frames_to_free[$];
  bit [21:0] frames_flipping[$];
  bit frame_free[bit [21:0]];
  int colour_out[2];
  longint colour_used[2];
  int unsigned kind_count[KIND_COUNT];
  int unsigned ops_started;
  int unsigned commits;
  int unsigned flips;
  int unsigned frames_freed;
  int unsigned wdones;
  int unsigned dest_error_percent;

  // Early wakes: the engine may pulse wake in the cycle before its table
  // shows the copy as done, and then stays quiet for a while, so a write
  // that misses such a wake is not rescued by the next one
  localparam int unsigned WAKE_DEADLINE = 400;
  int unsigned wake_deadline;
  localparam int unsigned QUIET_CYCLES = 500;
  int unsigned early_wake_percent;
  longint quiet_until;
  int ack_slot[$];
  int ack_line[$];
  bit tag_waiting[TAGS];
  longint tag_deadline[TAGS];
  int unsigned early_wakes;
  int unsigned parked_at_reset;
  int unsigned bias_only_answers;
  int unsigned bias_only_errors;

  int unsigned both_errors;
  int unsigned commit_returns;
  bit tag_commit_wait[TAGS];

  // Queued bank model of tenant_busy_queue and tenant_park_busy. As in the
  // bank, a fill and a write-back are chosen a cycle ahead with that cycle's
  // busy bits, and each is checked against the busy bits again when it is
  // taken. A write-back taken reads its data for a cycle and then goes into
  // the four-entry lane queue whatever the busy bits say. Fills and
  // write-backs take turns.
  localparam int unsigned BANK_QUEUE_DEPTH = 4;

  typedef struct {
    bit [31:0] line;
    bit [3:0] tenant;
    bit write;
    int tag;
    bit [DATA_W-1:0] data;
    bit directed;
    longint offered;
  } bank_entry_t;

  bit bank_queued;
  bank_entry_t bank_queue[$];
  bit fill_valid;
  bank_entry_t fill_candidate;
  bit wb_valid;
  bank_entry_t wb_candidate;
  bit wb_pending;
  bank_entry_t wb_pending_entry;
  bit prefer_fill;
  bit tag_reserved[TAGS];
  longint directed_offered;
  longint directed_write_offered;
  bit [31:0] directed_write_line[$];

  // Requests of the flood in the share wait queue, followed from the lane's
  // load and take events, and the bank's takes of the flood while it has one
  int flood_aside;
  int unsigned flood_aside_max;
  int unsigned flood_stepped_aside;
  int unsigned flood_pushed_while_aside;
  int unsigned stage_held_cycles;
  int unsigned aside_max;
  int unsigned aside_load_with_take;
  int unsigned writes_aside;
  int unsigned takes_above_first;
  int unsigned bank_writes;
  int unsigned returns_dropped;

  always @(posedge clk) begin
    if (!rst_n) begin
      flood_aside <= 0;
    end else begin
      flood_aside <= flood_aside
          + int'(dut.aside_load && (dut.translate_req.tenant == SHARE_FLOOD))
          - int'(dut.aside_take && (dut.aside_req.tenant == SHARE_FLOOD));
      if (share_watch) begin
        int unsigned held;
        held = $countones(dut.aside_held);
        aside_max = (held > aside_max) ? held : aside_max;
        flood_aside_max = (flood_aside > int'(flood_aside_max)) ? flood_aside : flood_aside_max;
        flood_stepped_aside += int'(dut.aside_load && (dut.translate_req.tenant == SHARE_FLOOD));
        stage_held_cycles += int'(dut.alloc_valid && !dut.alloc_ready && dut.alloc_share_full
            && !dut.aside_room);
        aside_load_with_take += int'(dut.aside_load && dut.aside_take);
        writes_aside += int'(dut.aside_load && dut.translate_req.write);
        takes_above_first += int'(dut.aside_take && (dut.aside_select != 0));
        returns_dropped += int'(dut.u_park.held_blocked);
      end
    end
  end

  function automatic int free_tag(input bit write);
    for (int slot = write ? 128 : 0; slot < (write ? 160 : 128); slot++) begin
      if (!tag_busy[slot] && !tag_reserved[slot]) begin
        return slot;
      end
    end
    return -1;
  endfunction

  // Choose the next fill or write-back with this cycle's busy bits. A
  // directed request goes first and keeps the cycle of its first offer until
  // it is taken.
  function automatic bit bank_choose(input bit write, output bank_entry_t entry);
    int unsigned in_bank;
    in_bank = open_count + bank_queue.size() + int'(wb_pending);
    entry.write = write;
    entry.directed = 1'b0;
    entry.offered = 0;
    entry.line = '0;
    if (write && (directed_write_line.size() != 0) && !line_tag_of.exists(
            directed_write_line[0]
        )) begin
      if (directed_write_offered == 0) begin
        directed_write_offered = cycle;
      end
      entry.line = directed_write_line[0];
      entry.directed = 1'b1;
      entry.offered = directed_write_offered;
    end else if (!write && (directed_line.size() != 0) && (in_bank < open_limit)
        && !line_tag_of.exists(
            directed_line[0]
        )) begin
      if (directed_offered == 0) begin
        directed_offered = cycle;
      end
      entry.line = directed_line[0];
      entry.directed = 1'b1;
      entry.offered = directed_offered;
    end else if (traffic_on && (in_bank < open_limit) && ($urandom_range(
            99
        ) < (write ? write_percent : offer_percent))) begin
      bit [25:0] page;
      page = pages[$urandom_range(pages.size()-1)];
      entry.line = {page, 6'($urandom())};
      entry.offered = cycle;
    end
    if (entry.offered == 0) begin
      return 1'b0;
    end
    entry.tenant = page_tenant[entry.line[31:6]];
    entry.tag = free_tag(write);
    for (int word = 0; word < DATA_W / 32; word++) begin
      entry.data[32*word+:32] = $urandom();
    end
    if (bank.busy[entry.tenant]) begin
      busy_skips++;
      return 1'b0;
    end
    if (line_tag_of.exists(entry.line) || (entry.tag < 0)) begin
      return 1'b0;
    end
    tag_reserved[entry.tag] = 1'b1;
    line_tag_of[entry.line] = entry.tag;
    return 1'b1;
  endfunction

  function automatic void bank_release(input bank_entry_t entry);
    tag_reserved[entry.tag] = 1'b0;
    line_tag_of.delete(entry.line);
  endfunction

  function automatic void bank_taken(input bank_entry_t entry);
    bank_writes += int'(entry.write);
    if ((entry.tenant == SHARE_FLOOD) && (flood_aside > 0) && share_watch) begin
      flood_pushed_while_aside++;
    end
    if (entry.directed && entry.write) begin
      void'(directed_write_line.pop_front());
      directed_write_offered = 0;
    end else if (entry.directed) begin
      void'(directed_line.pop_front());
      void'(directed_bias_only.pop_front());
      directed_offered = 0;
    end
  endfunction

  task automatic queued_bank_cycle();
    int unsigned count;
    bit fill_ready;
    bit wb_ready;
    bit room;
    bit fill_take;
    bit wb_take;

    // Room counts the queue as registered, before the lane's take
    count = bank_queue.size();
    if (bank.req_valid && bank.req_ready) begin
      void'(bank_queue.pop_front());
    end

    // Take a candidate unless its tenant turned busy
    fill_ready = fill_valid && !bank.busy[fill_candidate.tenant];
    wb_ready = wb_valid && !bank.busy[wb_candidate.tenant];
    room = (count + int'(wb_pending)) < BANK_QUEUE_DEPTH;
    fill_take = !wb_pending && fill_ready && room && (prefer_fill || !wb_ready);
    wb_take = wb_ready && room && !fill_take;

    if (wb_pending) begin
      bank_queue.push_back(wb_pending_entry);
    end else if (fill_take) begin
      bank_queue.push_back(fill_candidate);
    end
    if (fill_take) begin
      bank_taken(fill_candidate);
      prefer_fill = 1'b0;
    end else if (fill_valid) begin
      bank_release(fill_candidate);
    end
    if (wb_take) begin
      bank_taken(wb_candidate);
      prefer_fill = 1'b1;
      wb_pending_entry = wb_candidate;
    end else if (wb_valid) begin
      bank_release(wb_candidate);
    end
    wb_pending = wb_take;
    if (bank_queue.size() > BANK_QUEUE_DEPTH) begin
      $display("ERROR bank model queue holds %0d requests", bank_queue.size());
      errors++;
    end

    fill_valid = bank_choose(1'b0, fill_candidate);
    wb_valid   = bank_choose(1'b1, wb_candidate);

    // The queue head is what the lane sees next cycle
    bank.req_valid <= (bank_queue.size() != 0);
    if (bank_queue.size() != 0) begin
      bank.req.write <= bank_queue[0].write;
      bank.req.bias_only <= 1'b0;
      bank.req.line <= bank_queue[0].line;
      bank.req.tenant <= bank_queue[0].tenant;
      bank.req.tag <= LANE_TAG_W'(bank_queue[0].tag);
      bank.req.data <= bank_queue[0].data;
    end
  endtask

  // Tracking of a request the lane has taken from the bank
  task automatic open_tag(input int tag, input longint offered);
    tag_busy[tag] = 1'b1;
    tag_write[tag] = bank.req.write;
    tag_bias_only[tag] = bank.req.bias_only;
    tag_line[tag] = bank.req.line;
    tag_tenant[tag] = bank.req.tenant;
    tag_data[tag] = bank.req.data;
    tag_cycle[tag] = cycle;
    tag_offered[tag] = offered;
    tag_expect[tag].delete();
    tag_out[tag] = 0;
    tag_looked[tag] = 1'b0;
    tag_fail[tag] = 1'b0;
    tag_mem_err[tag] = 1'b0;
    tag_commit_wait[tag] = 1'b0;
    tag_waiting[tag] = 1'b0;
    open_count++;
    issued++;
  endtask

  // Bank model: offers one request per cycle, one per line in flight. Fills
  // use tags below 128 and write-backs the 32 tags from 128, as the bank does.
  always @(posedge clk) begin
    if (!rst_n) begin
      bank.req_valid <= 1'b0;
    end else if (bank_queued) begin
      if (bank.req_valid && bank.req_ready) begin
        int tag;
        tag = int'(bank.req.tag);
        tag_reserved[tag] = 1'b0;
        open_tag(tag, bank_queue[0].offered);
      end
      queued_bank_cycle();
    end else begin
      logic offer;
      int   tag;

      offer = bank.req_valid;
      if (bank.req_valid && bank.req_ready) begin
        tag = int'(bank.req.tag);
        open_tag(tag, offer_cycle);
        line_tag_of[bank.req.line] = tag;
        offer = 1'b0;
      end

      if (!offer) begin
        bit [31:0] line;
        bit [25:0] page;
        bit write;
        bit bias_only;
        tag = -1;
        write = ($urandom_range(99) < write_percent);
        // No draw at 0%, so that tests without bias-only reads keep their stimulus
        bias_only = !write && (bias_only_percent != 0) && ($urandom_range(99) < bias_only_percent);
        if ((directed_line.size() != 0) && (open_count < open_limit)) begin
          line = directed_line[0];
          write = 1'b0;
          bias_only = directed_bias_only[0];
          if (!line_tag_of.exists(line)) begin
            for (int slot = 0; slot < 128; slot++) begin
              if (!tag_busy[slot] && (tag < 0)) begin
                tag = slot;
              end
            end
          end
          if (tag >= 0) begin
            void'(directed_line.pop_front());
            void'(directed_bias_only.pop_front());
          end
        end else if (traffic_on && (open_count < open_limit) && ($urandom_range(
                99
            ) < offer_percent)) begin
          if ((op_slot.num() != 0) && ($urandom_range(99) < flight_percent)) begin
            page = flight_page();
          end else begin
            page = pages[$urandom_range(pages.size()-1)];
          end
          line = {page, 6'($urandom())};
          if (honor_busy && page_tenant.exists(page) && bank.busy[page_tenant[page]]) begin
            busy_skips++;
          end else if (!line_tag_of.exists(line) && !page_quiet.exists(page)) begin
            for (int slot = write ? 128 : 0; slot < (write ? 160 : 128); slot++) begin
              if (!tag_busy[slot] && (tag < 0)) begin
                tag = slot;
              end
            end
          end
        end
        if (tag >= 0) begin
          offer_cycle = cycle;
          bank.req_valid <= 1'b1;
          bank.req.write <= write;
          bank.req.bias_only <= bias_only;
          bank.req.line <= line;
          bank.req.tenant <= page_tenant.exists(
              line[31:6]
          ) ? page_tenant[line[31:6]] : 4'($urandom());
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

  function automatic access_t access_of(input bit [31:0] entry, input bit [31:0] line);
    access_t access;
    if (entry_in_hbm(entry)) begin
      access.addr = {4'b0, entry[21:0], line[5:0], 6'b0};
      access.port = hbm_port(access.addr[33:0]);
    end else begin
      access.addr = {line, 6'b0};
      access.port = ddr_port(access.addr);
    end
    return access;
  endfunction

  function automatic key_t access_key(input access_t access);
    return (access.port < NUM_HBM_PORTS) ? hbm_key(access.addr[33:0]) : ddr_key(access.addr);
  endfunction

  function automatic bit [25:0] flight_page();
    int index;
    index = $urandom_range(op_slot.num() - 1);
    foreach (op_slot[page]) begin
      if (index == 0) begin
        return page;
      end
      index--;
    end
    return pages[0];
  endfunction

  function automatic bit [21:0] fresh_frame();
    bit [21:0] frame;
    do begin
      frame = FRAME_FIRST + 22'($urandom_range(int'(FRAME_COUNT) - 1));
    end while (frame_used.exists(
        frame
    ));
    frame_used[frame] = 1'b1;
    frame_free.delete(frame);
    return frame;
  endfunction

  // Start an operation on a page that is not in flight
  function automatic void start_op();
    int slot;
    bit [25:0] page;
    slot = -1;
    for (int index = 0; index < MIG_SLOTS; index++) begin
      if (!ops[index].busy && (slot < 0)) begin
        slot = index;
      end
    end
    if (slot < 0) begin
      return;
    end
    page = pages[$urandom_range(pages.size()-1)];
    if (op_slot.exists(page) || walk_fails(page) || frame_fails(page)) begin
      return;
    end
    begin_op(slot, page);
  endfunction

  function automatic void begin_op(input int slot, input bit [25:0] page);
    bit [31:0] home;
    bit [31:0] dest;
    home = page_entry[page];
    dest = '0;
    dest[23] = home[23];
    if (entry_in_hbm(home)) begin
      dest[27:24] = 4'd0;
    end else begin
      dest[27:24] = home[27:24];
      dest[22] = 1'b1;
      dest[21:0] = fresh_frame();
    end

    // The destination holds junk until a line is copied
    for (int index = 0; index < LINES_PER_PAGE; index++) begin
      bit [DATA_W-1:0] junk;
      for (int word = 0; word < DATA_W / 32; word++) begin
        junk[32*word+:32] = $urandom();
      end
      store[access_key(access_of(dest, {page, 6'(index)}))] = junk;
      if (entry_in_hbm(dest) && ($urandom_range(99) < dest_error_percent)) begin
        write_error_key[access_key(access_of(dest, {page, 6'(index)}))] = 1'b1;
      end
    end

    ops[slot].busy = 1'b1;
    ops[slot].page = page;
    ops[slot].dest = dest;
    ops[slot].copied = '0;
    ops[slot].copying = '0;
    ops[slot].committing = 1'b0;
    op_slot[page] = slot;
    ops_started++;
  endfunction

  function automatic bit line_write_busy(input bit [31:0] line);
    return line_tag_of.exists(line) && tag_write[line_tag_of[line]];
  endfunction

  // Monitor and engine model. The steps run in this order in every cycle:
  // epoch check, lookups, memory requests, memory answers, completions, bank
  // answers, then the engine's own progress.
  always @(posedge clk) begin
    if (!rst_n) begin
      mig_lookup.hit   <= 1'b0;
      mig_lookup.wake  <= 1'b0;
      mig_lookup.epoch <= epoch_value;
    end else begin
      bit wake_next;
      wake_next = 1'b0;

      // Epoch: an access looked up and not answered keeps its colour busy, and
      // a colour with nothing out goes quiet within a few cycles
      for (int colour = 0; colour < 2; colour++) begin
        if ((colour_out[colour] > 0) && !mig_lookup.epoch_busy[colour]) begin
          $display("ERROR epoch_busy[%0d] low with %0d accesses of that colour out", colour,
                   colour_out[colour]);
          errors++;
        end
        if ((colour_out[colour] == 0) && (cycle > colour_used[colour] + 4)
            && mig_lookup.epoch_busy[colour]) begin
          $display("ERROR epoch_busy[%0d] high with nothing of that colour out", colour);
          errors++;
        end
      end

      // Lookups, answered from the table as it stands
      mig_lookup.hit <= 1'b0;
      if (mig_lookup.valid) begin
        bit [31:0] line;
        bit [5:0] lip;
        int tag;
        int slot;
        bit hit;
        bit read_dest;
        bit both;
        bit wait_copy;
        access_t home;
        access_t dest;
        answer_kind_e kind;

        lip  = mig_lookup.line_in_page;
        line = {mig_lookup.page, lip};
        lookups_mig++;
        if (!line_tag_of.exists(line)) begin
          $display("ERROR lookup of line %h with no request", line);
          errors++;
        end else begin
          tag = line_tag_of[line];
          if (tag_bias_only[tag]) begin
            $display("ERROR migration lookup of line %h for a bias-only read", line);
            errors++;
          end
          hit = op_slot.exists(mig_lookup.page);
          slot = hit ? op_slot[mig_lookup.page] : 0;
          read_dest = 1'b0;
          both = 1'b0;
          wait_copy = 1'b0;
          kind = KIND_MISS;
          if (mig_lookup.write != tag_write[tag]) begin
            $display("ERROR lookup of line %h with the wrong direction", line);
            errors++;
          end
          if (tag_expect[tag].size() != 0 || tag_out[tag] != 0) begin
            $display("ERROR line %h looked up again with accesses still out", line);
            errors++;
          end
          if (hit && tag_write[tag]) begin
            if (ops[slot].copying[lip] || (ops[slot].copied == '1)) begin
              wait_copy = 1'b1;
              kind = (ops[slot].copied == '1) ? KIND_WAIT_COMMIT : KIND_WRITE_WAIT;
            end else if (ops[slot].copied[lip]) begin
              both = 1'b1;
              kind = KIND_WRITE_BOTH;
            end else begin
              kind = KIND_WRITE_HOME;
            end
          end else if (hit) begin
            read_dest = ops[slot].copied[lip];
            kind = read_dest ? KIND_READ_DEST : KIND_READ_HOME;
          end
          kind_count[kind]++;
          tag_waiting[tag]  = wait_copy;
          tag_deadline[tag] = (wait_copy && mig_lookup.wake) ? cycle + wake_deadline : 0;
          if (kind == KIND_WAIT_COMMIT) begin
            tag_commit_wait[tag] = 1'b1;
          end else if (tag_commit_wait[tag] && !wait_copy) begin
            commit_returns += int'(!hit);
            tag_commit_wait[tag] = 1'b0;
          end

          mig_lookup.hit <= hit;
          mig_lookup.slot <= MIG_SLOT_W'(slot);
          mig_lookup.read_dest <= read_dest;
          mig_lookup.write_both <= both;
          mig_lookup.write_wait <= wait_copy;
          mig_lookup.dest <= hit ? ops[slot].dest : $urandom();

          colour_used[epoch_value] = cycle;
          tag_looked[tag] = 1'b1;
          tag_both[tag] = both;
          tag_expect[tag].delete();
          tag_fail[tag] = walk_fails(line[31:6]) || frame_fails(line[31:6]);
          if (hit && tag_write[tag] && !wait_copy) begin
            if (write_open[slot][lip]) begin
              $display("ERROR second tracked write to slot %0d line %0d", slot, lip);
              errors++;
            end
            write_open[slot][lip] = 1'b1;
          end
          if (!wait_copy) begin
            if (tag_fail[tag]) begin
              if (!walk_fails(line[31:6])) begin
                bad_frame_expected++;
              end
            end else begin
              home = access_of(page_entry[line[31:6]], line);
              dest = access_of(ops[slot].dest, line);
              tag_expect[tag].push_back(read_dest ? dest : home);
              if (both) begin
                tag_expect[tag].push_back(dest);
              end
              foreach (tag_expect[tag][index]) begin
                if (tag_expect[tag][index].port < NUM_HBM_PORTS) begin
                  frame_expected[tag_expect[tag][index].addr[33:12]]++;
                end
              end
              tag_colour[tag] = epoch_value;
              colour_out[epoch_value] += tag_expect[tag].size();
              hot_expected[hot_key(
                  line[31:6], tag_tenant[tag], entry_in_hbm(page_entry[line[31:6]])
              )]++;
            end
          end
        end
      end

      // Every write parked before or in a wake cycle comes back for a new
      // lookup soon after
      for (int tag = 0; tag < TAGS; tag++) begin
        if (tag_waiting[tag] && mig_lookup.wake && (tag_deadline[tag] == 0)) begin
          tag_deadline[tag] = cycle + wake_deadline;
        end
        if (tag_waiting[tag] && (tag_deadline[tag] != 0) && (cycle > tag_deadline[tag])) begin
          $display("ERROR parked write of line %h not looked up again %0d cycles after a wake",
                   tag_line[tag], wake_deadline);
          errors++;
          tag_deadline[tag] = 0;
          tag_waiting[tag]  = 1'b0;
        end
      end

      // Memory requests of the lane
      while (log_index < request_log.size()) begin
        request_t request;
        int tag;
        int match;
        bit [31:0] line;

        request = request_log[log_index];
        log_index++;
        if (request.source != int'(LANE)) begin
          continue;
        end
        tag   = int'(request.tag[LANE_TAG_W-1:0]);
        line  = tag_line[tag];
        match = -1;
        if (tag_busy[tag]) begin
          foreach (tag_expect[tag][index]) begin
            if ((tag_expect[tag][index].addr == request.addr)
                && (tag_expect[tag][index].port == int'(request.port)) && (match < 0)) begin
              match = index;
            end
          end
        end
        if (match < 0) begin
          $display("ERROR line %h (tag %0d) went to port %0d address %h, which no answer asked for",
                   line, tag, request.port, request.addr);
          errors++;
          continue;
        end
        tag_expect[tag].delete(match);
        if (share_watch && (tag_tenant[tag] == SHARE_VICTIM) && (tag_out[tag] == 0)) begin
          share_waits.push_back(request.cycle - (honor_busy ? tag_offered[tag] : tag_cycle[tag]));
        end
        tag_out[tag]++;
        if ((request.write != tag_write[tag]) || (request.strb != '1) || !bias_allowed(
                line[31:6], tag_cycle[tag], request.tag[LANE_TAG_W]
            )) begin
          $display("ERROR line %h request fields wrong", line);
          errors++;
        end
        if ((request.port < NUM_HBM_PORTS) && frame_free.exists(request.addr[33:12])) begin
          $display("ERROR line %h reached frame %h after it was freed", line, request.addr[33:12]);
          errors++;
        end
      end

      // Memory answers
      if (lane_mem.rsp_valid) begin
        int tag;
        tag = int'(lane_mem.rsp.tag[LANE_TAG_W-1:0]);
        if (!tag_busy[tag] || (tag_out[tag] == 0)) begin
          $display("ERROR memory answer for tag %0d with nothing out", tag);
          errors++;
        end else begin
          tag_out[tag]--;
          colour_out[tag_colour[tag]]--;
          colour_used[tag_colour[tag]] = cycle;
          if (lane_mem.rsp.resp != AXI_RESP_OKAY) begin
            tag_mem_err[tag] = 1'b1;
          end
        end
      end

      // Write completions
      if (mig_lookup.wdone_valid) begin
        int slot;
        int lip;
        bit [31:0] line;
        slot = int'(mig_lookup.wdone_slot);
        lip  = int'(mig_lookup.wdone_line_in_page);
        line = {ops[slot].page, 6'(lip)};
        wdones++;
        if (!write_open[slot][lip]) begin
          $display("ERROR completion for slot %0d line %0d with no write", slot, lip);
          errors++;
        end else if (!line_tag_of.exists(line)) begin
          $display("ERROR completion for line %h with no request", line);
          errors++;
        end else if ((tag_expect[line_tag_of[line]].size() != 0)
                     || (tag_out[line_tag_of[line]] != 0)) begin
          $display("ERROR completion for line %h before all of its B responses", line);
          errors++;
        end
        write_open[slot][lip] = 1'b0;
      end

      // Answers to the bank
      if (bank.rsp_valid) begin
        int tag;
        bit [31:0] line;
        bit expect_err;

        tag  = int'(bank.rsp.tag);
        line = tag_line[tag];
        if (!tag_busy[tag]) begin
          $display("ERROR answer for idle tag %0d", tag);
          errors++;
        end else begin
          expect_err = tag_fail[tag] || tag_mem_err[tag];
          if (tag_bias_only[tag]) begin
            // Translated and answered in the lane, failing as a fill would
            expect_err = walk_fails(line[31:6]) || frame_fails(line[31:6]);
            if (frame_fails(line[31:6]) && !walk_fails(line[31:6])) begin
              bad_frame_expected++;
            end
            bias_only_answers++;
            bias_only_errors += int'(expect_err);
          end else if (!tag_looked[tag]) begin
            $display("ERROR line %h answered without a migration lookup", line);
            errors++;
          end
          if ((tag_expect[tag].size() != 0) || (tag_out[tag] != 0)) begin
            $display("ERROR line %h answered with %0d accesses unsent and %0d out", line,
                     tag_expect[tag].size(), tag_out[tag]);
            errors++;
          end
          if (bank.rsp.write != tag_write[tag]) begin
            $display("ERROR tag %0d answered write=%0d", tag, bank.rsp.write);
            errors++;
          end
          if (bank.rsp.err != expect_err) begin
            $display("ERROR line %h answered err=%0d, expected %0d", line, bank.rsp.err,
                     expect_err);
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
          if (!bank.rsp.err && !tag_write[tag] && !tag_bias_only[tag] && !line_unknown.exists(
                  line
              ) && (bank.rsp.data != line_data[line])) begin
            $display("ERROR line %h read wrong data", line);
            errors++;
          end
          if (tag_write[tag] && op_slot.exists(
                  line[31:6]
              ) && write_open[op_slot[line[31:6]]][line[5:0]]) begin
            $display("ERROR write of line %h answered without its completion", line);
            errors++;
          end
          if (tag_write[tag] && !bank.rsp.err) begin
            line_data[line] = tag_data[tag];
            line_unknown.delete(line);
          end else if (tag_write[tag]) begin
            line_unknown[line] = 1'b1;
          end
          if (bank.rsp.err) begin
            err_answers++;
            both_errors += int'(tag_both[tag]);
          end
          tag_busy[tag] = 1'b0;
          line_tag_of.delete(line);
          open_count--;
          answered++;
        end
      end

      // Commit: the shootdown was accepted, so later lookups see the new home
      if (shooting && mig.shoot_valid && mig.shoot_ready) begin
        int slot;
        bit [31:0] old_entry;
        slot = op_slot[mig.shoot_page];
        old_entry = page_entry[ops[slot].page];
        page_entry[ops[slot].page] = ops[slot].dest;
        if (entry_in_hbm(old_entry)) begin
          frames_to_free.push_back(old_entry[21:0]);
        end
        op_slot.delete(ops[slot].page);
        ops[slot].busy = 1'b0;
        mig.shoot_valid <= 1'b0;
        shooting  = 1'b0;
        wake_next = 1'b1;
        commits++;
      end

      // Copies acknowledged after an early wake
      while (ack_slot.size() != 0) begin
        int slot;
        int lip;
        bit [31:0] line;
        slot = ack_slot.pop_front();
        lip = ack_line.pop_front();
        line = {ops[slot].page, 6'(lip)};
        store[access_key(access_of(ops[slot].dest, line))] =
            peek(access_key(access_of(page_entry[ops[slot].page], line)));
        ops[slot].copying[lip] = 1'b0;
        ops[slot].copied[lip] = 1'b1;
      end

      // Copies and commits
      for (int slot = 0; slot < MIG_SLOTS; slot++) begin
        if (ops[slot].busy && !ops[slot].committing) begin
          for (int lip = 0; lip < LINES_PER_PAGE; lip++) begin
            bit [31:0] line;
            line = {ops[slot].page, 6'(lip)};
            if (ops[slot].copying[lip] && (ops[slot].due[lip] <= cycle)
                && (cycle >= quiet_until)) begin
              wake_next = 1'b1;
              if ((early_wakes < 10) && ($urandom_range(99) < early_wake_percent)) begin
                ack_slot.push_back(slot);
                ack_line.push_back(lip);
                quiet_until = cycle + QUIET_CYCLES;
                early_wakes++;
              end else begin
                store[access_key(access_of(ops[slot].dest, line))] =
                    peek(access_key(access_of(page_entry[ops[slot].page], line)));
                ops[slot].copying[lip] = 1'b0;
                ops[slot].copied[lip] = 1'b1;
              end
            end else if (!ops[slot].copying[lip] && !ops[slot].copied[lip] && !line_write_busy(
                    line
                ) && ($urandom_range(
                    999
                ) < copy_percent)) begin
              ops[slot].copying[lip] = 1'b1;
              ops[slot].due[lip] = cycle + longint'($urandom_range(copy_max, copy_min));
            end
          end
          if ((ops[slot].copied == '1) && (write_open[slot] == '0) && !shooting
              && (cycle >= quiet_until)) begin
            ops[slot].committing = 1'b1;
            poke_entry(REMAP_BASE, ops[slot].page, ops[slot].dest);
            mig.shoot_valid <= 1'b1;
            mig.shoot_page  <= ops[slot].page;
            shooting = 1'b1;
          end
        end
      end

      // Free demoted frames once the old colour is quiet
      if (flip_wait && (cycle > flip_cycle + 1) && !mig_lookup.epoch_busy[flip_colour]) begin
        foreach (frames_flipping[index]) begin
          frame_free[frames_flipping[index]] = 1'b1;
          frame_used.delete(frames_flipping[index]);
          frames_freed++;
        end
        frames_flipping.delete();
        flip_wait = 1'b0;
      end
      if (!flip_wait && (frames_to_free.size() != 0)) begin
        frames_flipping = frames_to_free;
        frames_to_free.delete();
        flip_colour = epoch_value;
        epoch_value = !epoch_value;
        flip_wait   = 1'b1;
        flip_cycle  = cycle;
        flips++;
      end
      mig_lookup.epoch <= epoch_value;

      if (mig_on && ($urandom_range(999) < mig_percent)) begin
        start_op();
      end
      mig_lookup.wake <= wake_next;
    end
  end

  // No random number is drawn without holds, so other runs keep their traffic
  function automatic bit hold_starts();
    return (accessed_hold_permille != 0) && ($urandom_range(999) < accessed_hold_permille);
  endfunction

  // Allocator ready for accessed-bit reports, low in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      accessed.ready <= 1'b0;
      accessed_hold_left = 0;
    end else if (accessed_hold_left != 0) begin
      accessed.ready <= 1'b0;
      accessed_hold_left--;
    end else if (hold_starts()) begin
      accessed.ready <= 1'b0;
      accessed_hold_left = $urandom_range(199);
    end else begin
      accessed.ready <= 1'b1;
    end
  end

  // An HBM access reaches memory at most REPORTS_WAITING reports ahead of
  // the allocator, because the lane holds its accesses behind a full report
  // queue
  always @(posedge clk) begin
    if (!rst_n) begin
      hbm_ahead = 0;
    end else begin
      if (lane_mem.req_valid && lane_mem.req_ready && (lane_mem.req.port < NUM_HBM_PORTS)) begin
        hbm_ahead++;
      end
      if (accessed.valid && accessed.ready) begin
        hbm_ahead--;
      end
      if (accessed.valid && !accessed.ready) begin
        accessed_held_cycles++;
      end
      if (hbm_ahead > hbm_ahead_max) begin
        hbm_ahead_max = hbm_ahead;
      end
      if (hbm_ahead > REPORTS_WAITING) begin
        $display("ERROR %0d HBM accesses at memory ahead of their accessed-bit reports", hbm_ahead);
        errors++;
      end
    end
  end

  // Reports and faults
  always @(posedge clk) begin
    if (rst_n) begin
      if (hot.valid) begin
        hot_seen[hot_key(hot.page, hot.tenant, hot.in_hbm)]++;
      end
      if (accessed.valid && accessed.ready) begin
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
    while ((open_count != 0) || bank.req_valid || accessed.valid || fill_valid || wb_valid
        || wb_pending || (bank_queue.size() != 0)) begin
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
    bias_only_percent = 10;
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
    bias_only_percent = 15;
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
    bias_only_percent = 15;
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


  // Bias-only reads
  function automatic int unsigned walk_reads();
    int unsigned count = 0;
    foreach (request_log[index]) begin
      count += int'(request_log[index].source == 4);
    end
    return count;
  endfunction

  task automatic directed_read(input bit [31:0] line, input bit bias_only);
    directed_line.push_back(line);
    directed_bias_only.push_back(bias_only);
    while (directed_line.size() != 0) begin
      @(posedge clk);
    end
    @(posedge clk);
    drain(5000);
  endtask

  // A bias-only read that misses walks the table, one that hits does not, a
  // failing walk answers err, and none of them reaches memory or reports an
  // access. Then bias-only reads mixed into random traffic.
  task automatic test_bias_only();
    bit [25:0] good[$];
    bit [25:0] failing[$];
    bit [25:0] page;
    int unsigned reads_before;
    int unsigned lookups_before;
    int unsigned answers_before;
    for (int index = 0; index < 10; index++) begin
      page = fresh_page();
      add_page(page, make_entry((index == 9) ? 2 : (index % 2)));
      if (index < 9) begin
        good.push_back(page);
      end
    end
    for (int index = 0; index < 3; index++) begin
      page = fresh_page();
      add_page(page, make_entry(index % 2));
      error_key[hbm_key(entry_addr(REMAP_BASE, page))] = 1'b1;
      failing.push_back(page);
    end

    // First access of each page: a remap miss and a walk
    foreach (good[index]) begin
      reads_before   = walk_reads();
      lookups_before = lookups;
      answers_before = bias_only_answers;
      directed_read({good[index], 6'($urandom())}, 1'b1);
      if ((lookups != lookups_before + 1) || (walk_reads() != reads_before + 1)
          || (bias_only_answers != answers_before + 1)) begin
        $display("ERROR bias-only miss of page %h: %0d lookups, %0d walk reads, %0d answers",
                 good[index], lookups - lookups_before, walk_reads() - reads_before,
                 bias_only_answers - answers_before);
        errors++;
      end
    end

    // Again: translation buffer hits, so nothing leaves the lane
    for (int round = 0; round < 4; round++) begin
      foreach (good[index]) begin
        lookups_before = lookups;
        reads_before   = walk_reads();
        directed_read({good[index], 6'($urandom())}, 1'b1);
        if ((lookups != lookups_before) || (walk_reads() != reads_before)) begin
          $display("ERROR bias-only hit of page %h looked up again", good[index]);
          errors++;
        end
      end
    end

    // Failing walks answer err every time, because errors are not cached
    for (int round = 0; round < 2; round++) begin
      foreach (failing[index]) begin
        answers_before = bias_only_errors;
        reads_before   = walk_reads();
        directed_read({failing[index], 6'($urandom())}, 1'b1);
        if ((bias_only_errors != answers_before + 1) || (walk_reads() == reads_before)) begin
          $display("ERROR bias-only read of page %h with a failing walk", failing[index]);
          errors++;
        end
      end
    end

    // Ordinary reads still go to memory and carry the bias
    foreach (good[index]) begin
      reads_before = request_log.size();
      directed_read({good[index], 6'($urandom())}, 1'b0);
      if (request_log.size() != reads_before + 1) begin
        $display("ERROR ordinary read of page %h made %0d memory requests", good[index],
                 request_log.size() - reads_before);
        errors++;
      end
    end

    // Mixed with fills, write-backs and walks of new pages
    for (int index = 0; index < 12; index++) begin
      add_page(fresh_page(), make_entry(index % 2));
    end
    bias_only_percent = 30;
    run_traffic(6000);
    $display("bias_only: %0d requests, %0d bias-only answers, %0d of them err, %0d lookups",
             issued, bias_only_answers, bias_only_errors, lookups);
    if ((bias_only_answers < 500) || (bias_only_errors < 6)) begin
      $display("ERROR too few bias-only reads");
      errors++;
    end
  endtask

  // Reset the lane, the remap unit and the engine model under traffic. A
  // shootdown already sent commits its page, because the table holds the new
  // entry; every other operation is dropped and its page stays at its home.
  // Writes in flight may or may not have landed, so take memory as it is.
  task automatic reset_under_traffic();
    rst_n <= 1'b0;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    mig.shoot_valid <= 1'b0;
    for (int slot = 0; slot < MIG_SLOTS; slot++) begin
      if (ops[slot].busy && ops[slot].committing) begin
        page_entry[ops[slot].page] = ops[slot].dest;
        commits++;
      end
      ops[slot].busy = 1'b0;
    end
    op_slot.delete();
    shooting   = 1'b0;
    write_open = '0;
    ack_slot.delete();
    ack_line.delete();
    quiet_until = 0;
    foreach (frames_flipping[index]) begin
      frames_to_free.push_back(frames_flipping[index]);
    end
    frames_flipping.delete();
    foreach (frames_to_free[index]) begin
      frame_free[frames_to_free[index]] = 1'b1;
      frame_used.delete(frames_to_free[index]);
    end
    frames_to_free.delete();
    flip_wait = 1'b0;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (tag_busy[tag]) begin
        line_data[tag_line[tag]] = peek(phys_key(tag_line[tag]));
        line_unknown.delete(tag_line[tag]);
        tag_busy[tag] = 1'b0;
        tag_expect[tag].delete();
        tag_out[tag] = 0;
      end
      tag_waiting[tag] = 1'b0;
    end
    line_tag_of.delete();
    colour_out[0] = 0;
    colour_out[1] = 0;
    open_count = 0;
    hot_expected.delete();
    hot_seen.delete();
    frame_expected.delete();
    frame_seen.delete();
    bad_frame_expected = 0;
    bad_frame_faults = 0;
    log_index = request_log.size();
    rst_n <= 1'b1;
  endtask

  task automatic test_reset();
    for (int index = 0; index < 20; index++) begin
      add_page(fresh_page(), make_entry(index % 2));
    end
    for (int round = 0; round < 4; round++) begin
      traffic_on = 1'b1;
      repeat ($urandom_range(3000, 500)) @(posedge clk);
      reset_under_traffic();

      // The bank offers a request in the first cycle after reset
      repeat ($urandom_range(2000, 500)) @(posedge clk);
      drain(20000);
      check_reports();
    end
    $display("reset: %0d requests answered across four resets", answered);
  endtask

  // Reset with page operations, parked writes and writes to both places in
  // flight, then traffic again from the first cycle
  task automatic test_mig_reset();
    write_percent = 60;
    mig_percent = 30;
    flight_percent = 70;
    copy_percent = 20;
    copy_min = 20;
    copy_max = 150;
    setup_migration(10);
    for (int round = 0; round < 4; round++) begin
      traffic_on = 1'b1;
      repeat ($urandom_range(3000, 800)) @(posedge clk);
      foreach (tag_waiting[tag]) begin
        parked_at_reset += int'(tag_busy[tag] && tag_waiting[tag]);
      end
      reset_under_traffic();
      repeat ($urandom_range(2000, 500)) @(posedge clk);
    end
    drain(20000);
    finish_ops(30000);
    check_migration();
    require(commits >= 5, "five commits");
    require(parked_at_reset != 0, "a parked write at a reset");
    $display("mig_reset: %0d writes parked at the four resets", parked_at_reset);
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

  // Let every operation commit and every freed frame settle
  task automatic finish_ops(input int unsigned limit);
    int unsigned waited;
    bit busy;
    mig_on = 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = shooting || flip_wait || (frames_to_free.size() != 0);
      for (int slot = 0; slot < MIG_SLOTS; slot++) begin
        busy |= ops[slot].busy;
      end
    end while (busy && (waited < limit));
    if (busy) begin
      $display("ERROR page operations still open after %0d cycles", limit);
      errors++;
    end
  endtask

  task automatic check_migration();
    if (write_open != '0) begin
      $display("ERROR writes without a completion at the end");
      errors++;
    end
    if ((colour_out[0] != 0) || (colour_out[1] != 0)) begin
      $display("ERROR accesses still counted out at the end: %0d and %0d", colour_out[0],
               colour_out[1]);
      errors++;
    end
    $display("answers: miss %0d, read home %0d, read dest %0d, write home %0d, both %0d,",
             kind_count[KIND_MISS], kind_count[KIND_READ_HOME], kind_count[KIND_READ_DEST],
             kind_count[KIND_WRITE_HOME], kind_count[KIND_WRITE_BOTH]);
    $display("  wait for copy %0d, wait for commit %0d; %0d operations, %0d commits,",
             kind_count[KIND_WRITE_WAIT], kind_count[KIND_WAIT_COMMIT], ops_started, commits);
    $display("  %0d completions, %0d epoch flips, %0d frames freed", wdones, flips, frames_freed);
  endtask

  // One tenant floods the lane with reads of fresh pages, each a slow walk,
  // while another reads pages whose entries sit in the remap cache. Every read
  // of the second tenant must reach memory within SHARE_BOUND cycles of the
  // lane taking it, because the flood holds at most its share of the pending
  // requests and lookups.
  localparam int unsigned SHARE_BOUND = 40;

  always @(posedge clk) begin
    if (rst_n && share_watch && bank.busy[SHARE_FLOOD]) begin
      busy_cycles++;
    end
  end

  // Worst and mean wait of the victim's reads to memory
  function automatic void share_wait_figures(output longint worst, output real mean);
    worst = 0;
    mean  = 0.0;
    foreach (share_waits[index]) begin
      worst = share_waits[index] > worst ? share_waits[index] : worst;
      mean += real'(share_waits[index]);
    end
    mean = share_waits.size() == 0 ? 0.0 : mean / real'(share_waits.size());
  endfunction

  // Victim pages warmed by one read each, then the flood's pages, which
  // alone take random traffic
  task automatic share_pages(ref bit [25:0] victim_pages[$]);
    for (int index = 0; index < 4; index++) begin
      victim_pages.push_back(fresh_page());
      add_page(victim_pages[index], make_entry(index % 2));
      page_tenant[victim_pages[index]] = SHARE_VICTIM;
    end
    foreach (victim_pages[index]) begin
      directed_read({victim_pages[index], 6'd0}, 1'b0);
    end
    pages.delete();
    for (int index = 0; index < 600; index++) begin
      bit [25:0] page = fresh_page();
      add_page(page, make_entry(0));
      page_tenant[page] = SHARE_FLOOD;
    end
  endtask

  task automatic test_tenant_share(input int unsigned flood_write_percent);
    bit [25:0] victim_pages[$];
    longint worst;
    real mean;
    min_latency = 150;
    max_latency = 200;
    write_percent = flood_write_percent;
    open_limit = 128;
    offer_percent = 100;
    share_pages(victim_pages);
    traffic_on = 1'b1;
    repeat (500) @(posedge clk);
    share_watch = 1'b1;
    for (int index = 0; index < 60; index++) begin
      directed_line.push_back({victim_pages[index%4], 6'(1 + index)});
      directed_bias_only.push_back(1'b0);
      while (directed_line.size() != 0) begin
        @(posedge clk);
      end
      repeat ($urandom_range(60, 20)) @(posedge clk);
    end
    traffic_on = 1'b0;
    drain(20000);
    share_watch = 1'b0;

    share_wait_figures(worst, mean);
    $display(
        "tenant_share: %0d reads of tenant %0d beside %0d flood requests, wait to memory mean %0.1f worst %0d cycles (bound %0d)",
        share_waits.size(), SHARE_VICTIM, issued, mean, worst, SHARE_BOUND);
    require(share_waits.size() == 60, "60 reads of the second tenant at memory");
    if (worst > longint'(SHARE_BOUND)) begin
      $display("ERROR a read of tenant %0d waited %0d cycles for memory beside the flood",
               SHARE_VICTIM, worst);
      errors++;
    end
  endtask

  // Tenant 9 parks writes on a page under promotion, then floods the lane
  // with reads of fresh pages until it holds its share. The promotion then
  // commits, the wake sends the writes back to a translation buffer that no
  // longer holds their page, and tenant 3 reads pages whose entries are in
  // the buffer right behind them. The flood's walks take 300 to 400 cycles,
  // so a held translate stage shows as a wait of one answer gap or more.
  localparam int unsigned PARK_ROUNDS = 8;
  localparam int unsigned PARK_WRITES = 6;
  localparam int unsigned PARK_VICTIM_READS = 8;
  localparam int unsigned PARK_MEAN_BOUND = 15;

  function automatic int unsigned parked_writes(input bit [25:0] page);
    int unsigned count = 0;
    for (int tag = 128; tag < 160; tag++) begin
      count += int'(tag_busy[tag] && tag_waiting[tag] && (tag_line[tag][31:6] == page));
    end
    return count;
  endfunction

  function automatic int unsigned open_writes(input bit [25:0] page);
    int unsigned count = 0;
    for (int tag = 128; tag < 160; tag++) begin
      count += int'(tag_busy[tag] && (tag_line[tag][31:6] == page));
    end
    return count;
  endfunction

  task automatic test_tenant_park_busy();
    bit [25:0] victim_pages[$];
    longint worst;
    real mean;
    int unsigned waited;
    int unsigned busy_at_wake;
    min_latency = 300;
    max_latency = 400;
    honor_busy = 1'b1;
    bank_queued = 1'b1;
    write_percent = 0;
    open_limit = 128;
    offer_percent = 100;
    copy_percent = 0;
    // Each parked write waits for one answer of the flood's walks per write
    // ahead of it, and then for its own walk
    wake_deadline = (PARK_WRITES + 2) * (max_latency + 100);
    busy_at_wake = 0;

    share_pages(victim_pages);

    for (int round = 0; round < PARK_ROUNDS; round++) begin
      bit [25:0] page;
      int slot;

      // A page of the flood's tenant under promotion, with every line copying
      page = fresh_page();
      add_page(page, make_entry(0));
      void'(pages.pop_back());
      page_tenant[page] = SHARE_FLOOD;
      slot = -1;
      for (int index = 0; index < MIG_SLOTS; index++) begin
        if (!ops[index].busy && (slot < 0)) begin
          slot = index;
        end
      end
      begin_op(slot, page);
      ops[slot].copying = '1;
      for (int lip = 0; lip < LINES_PER_PAGE; lip++) begin
        ops[slot].due[lip] = 64'h7fff_ffff_ffff_ffff;
      end

      // Its writes park while the tenant is idle
      for (int lip = 0; lip < PARK_WRITES; lip++) begin
        directed_write_line.push_back({page, 6'(lip)});
      end
      waited = 0;
      while ((parked_writes(
          page
      ) < PARK_WRITES) && (waited < 5000)) begin
        @(posedge clk);
        waited++;
      end
      require(parked_writes(page) == PARK_WRITES, "every write of the round parked");

      // The flood takes the tenant to its share, and the commit wakes the
      // lane while it holds it
      traffic_on = 1'b1;
      repeat (600) @(posedge clk);
      waited = 0;
      while (!bank.busy[SHARE_FLOOD] && (waited < 2000)) begin
        @(posedge clk);
        waited++;
      end
      busy_at_wake += int'(dut.u_miss.busy[SHARE_FLOOD]);
      share_watch = 1'b1;
      for (int lip = 0; lip < LINES_PER_PAGE; lip++) begin
        ops[slot].due[lip] = cycle;
      end
      @(posedge clk);
      while (!mig_lookup.wake) @(posedge clk);
      for (int index = 0; index < PARK_VICTIM_READS; index++) begin
        directed_line.push_back({victim_pages[index%4], 6'(1 + round * PARK_VICTIM_READS + index)});
        directed_bias_only.push_back(1'b0);
        repeat (8) @(posedge clk);
      end
      while (directed_line.size() != 0) @(posedge clk);
      waited = 0;
      while ((open_writes(
          page
      ) != 0) && (waited < 20000)) begin
        @(posedge clk);
        waited++;
      end
      require(open_writes(page) == 0, "every parked write of the round answered");
      share_watch = 1'b0;
      traffic_on  = 1'b0;
      drain(20000);
    end

    share_wait_figures(worst, mean);
    $display(
        "tenant_park_busy: %0d rounds of %0d parked writes, tenant %0d at its share at %0d wakes",
        PARK_ROUNDS, PARK_WRITES, SHARE_FLOOD, busy_at_wake);
    $display(
        "  %0d reads of tenant %0d, wait to memory mean %0.1f worst %0d cycles (bounds %0d and %0d)",
        share_waits.size(), SHARE_VICTIM, mean, worst, PARK_MEAN_BOUND, SHARE_BOUND);
    $display("  %0d writes set aside, share wait queue at most %0d entries, stage held %0d cycles",
             writes_aside, aside_max, stage_held_cycles);
    $display("  %0d flood requests set aside, %0d loads in the cycle of a take",
             flood_stepped_aside, aside_load_with_take);
    $display(
        "  %0d takes from a place other than the first, %0d parked writes dropped from the return register",
        takes_above_first, returns_dropped);
    require(share_waits.size() == PARK_ROUNDS * PARK_VICTIM_READS,
            "every read of tenant 3 at memory");
    require(busy_at_wake == PARK_ROUNDS, "tenant 9 at its share at every wake");
    require(commits == PARK_ROUNDS, "a commit every round");
    require(aside_max == akm_lane_pkg::LANE_ASIDE, "a full share wait queue");
    if ((worst > longint'(SHARE_BOUND)) || (mean > real'(PARK_MEAN_BOUND))) begin
      $display("ERROR reads of tenant %0d waited behind returning parked writes", SHARE_VICTIM);
      errors++;
    end
    if (writes_aside != 0) begin
      $display("ERROR %0d returning parked writes were refused for their share", writes_aside);
      errors++;
    end
    if (stage_held_cycles != 0) begin
      $display("ERROR a share-refused request held the translate stage for %0d cycles",
               stage_held_cycles);
      errors++;
    end
    if (flood_pushed_while_aside != 0) begin
      $display("ERROR the bank took %0d flood requests while one waited in the share queue",
               flood_pushed_while_aside);
      errors++;
    end
  endtask

  task automatic require(input bit condition, input string what);
    if (!condition) begin
      $display("ERROR the test did not reach: %s", what);
      errors++;
    end
  endtask

  task automatic setup_migration(input int page_count);
    for (int index = 0; index < page_count; index++) begin
      add_page(fresh_page(), make_entry(index % 2));
    end
    mig_on = 1'b1;
  endtask

  // Every answer kind, with routes, data and completions checked
  task automatic test_mig_routing();
    mig_percent = 20;
    flight_percent = 60;
    copy_percent = 20;
    copy_min = 10;
    copy_max = 80;
    dest_error_percent = 3;
    setup_migration(16);
    run_traffic(10000);
    finish_ops(30000);
    check_migration();
    for (int kind = 0; kind < KIND_COUNT; kind++) begin
      answer_kind_e named;
      named = answer_kind_e'(kind);
      require(kind_count[kind] != 0, named.name());
    end
    require(commits >= 10, "ten commits");
    require(both_errors != 0, "a write to both places whose second write failed");
    $display("  %0d writes to both places answered with an error", both_errors);
  endtask

  // Writes park while their line is copied and after the last copy, and
  // come back through translation after the wake
  task automatic test_mig_park_wake();
    write_percent = 70;
    mig_percent = 30;
    flight_percent = 85;
    copy_percent = 8;
    copy_min = 80;
    copy_max = 250;
    early_wake_percent = 2;
    setup_migration(6);
    run_traffic(12000);
    finish_ops(30000);
    check_migration();
    require(kind_count[KIND_WRITE_WAIT] >= 50, "50 writes parked for a copy");
    require(kind_count[KIND_WAIT_COMMIT] >= 5, "5 writes parked for a commit");
    require(commit_returns >= 5, "5 parked writes sent to the new home after a commit");
    require(early_wakes == 10, "ten early wakes");
    $display("  %0d early wakes", early_wakes);
    require(commits >= 10, "ten commits");
  endtask

  // Demoted frames are freed only after the old epoch colour is quiet, and
  // nothing reaches a freed frame
  task automatic test_mig_epoch();
    min_latency = 40;
    max_latency = 200;
    mig_percent = 40;
    flight_percent = 50;
    copy_percent = 30;
    copy_min = 10;
    copy_max = 60;
    setup_migration(12);
    run_traffic(15000);
    finish_ops(30000);
    drain(20000);
    check_migration();
    require(flips >= 5, "five epoch flips");
    require(frames_freed >= 5, "five frames freed");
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
    mig_lookup.hit = 1'b0;
    mig_lookup.slot = '0;
    mig_lookup.read_dest = 1'b0;
    mig_lookup.write_both = 1'b0;
    mig_lookup.write_wait = 1'b0;
    mig_lookup.dest = '0;
    mig_lookup.wake = 1'b0;
    mig_lookup.epoch = 1'b0;
    epoch_value = 1'b0;
    mig_on = 1'b0;
    dest_error_percent = 0;
    early_wake_percent = 0;
    quiet_until = 0;
    early_wakes = 0;
    parked_at_reset = 0;
    both_errors = 0;
    mig_percent = 0;
    flight_percent = 0;
    copy_percent = 20;
    copy_min = 10;
    copy_max = 80;
    shooting = 1'b0;
    flip_wait = 1'b0;
    write_open = '0;
    mig.write_valid = 1'b0;
    mig.write_page = '0;
    mig.write_entry = '0;
    mig.shoot_valid = 1'b0;
    mig.shoot_page = '0;
    traffic_on = 1'b0;
    share_watch = 1'b0;
    bank_queued = 1'b0;
    fill_valid = 1'b0;
    wb_valid = 1'b0;
    wb_pending = 1'b0;
    prefer_fill = 1'b0;
    directed_write_offered = 0;
    aside_max = 0;
    aside_load_with_take = 0;
    writes_aside = 0;
    takes_above_first = 0;
    bank_writes = 0;
    returns_dropped = 0;
    wake_deadline = WAKE_DEADLINE;
    directed_offered = 0;
    flood_aside_max = 0;
    flood_stepped_aside = 0;
    flood_pushed_while_aside = 0;
    stage_held_cycles = 0;
    offer_percent = 70;
    write_percent = 40;
    open_limit = 64;
    bias_only_percent = 0;
    min_latency = 20;
    max_latency = 80;
    stall_percent = 10;
    accessed_hold_permille = 0;
    accessed_held_cycles = 0;
    hbm_ahead_max = 0;

    void'($value$plusargs("BIAS_ONLY_PERCENT=%d", bias_only_percent));
    void'($value$plusargs("ACCESSED_HOLD=%d", accessed_hold_permille));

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
      "mig_routing": test_mig_routing();
      "mig_park_wake": test_mig_park_wake();
      "mig_epoch": test_mig_epoch();
      // Seeds of mig_epoch on which a parked write once missed the wake
      // deadline, when the walker had eight walks
      "mig_epoch_wake": test_mig_epoch();
      "mig_reset": test_mig_reset();
      "bias_only": test_bias_only();
      "tenant_share": test_tenant_share(0);
      "tenant_busy": begin
        honor_busy = 1'b1;
        test_tenant_share(0);
        $display("tenant_busy: tenant %0d busy for %0d cycles, %0d offers held back", SHARE_FLOOD,
                 busy_cycles, busy_skips);
        require(busy_cycles > 1000, "tenant 9 busy for over 1,000 cycles");
        require(busy_skips > 100, "over 100 offers held back for a busy tenant");
      end
      "tenant_busy_queue": begin
        honor_busy  = 1'b1;
        bank_queued = 1'b1;
        test_tenant_share(20);
        $display("tenant_busy_queue: tenant %0d busy for %0d cycles, %0d offers held back",
                 SHARE_FLOOD, busy_cycles, busy_skips);
        $display("  %0d flood requests set aside, at most %0d at once, %0d pushed while one waited",
                 flood_stepped_aside, flood_aside_max, flood_pushed_while_aside);
        $display("  translate stage held by a share-refused request for %0d cycles",
                 stage_held_cycles);
        $display("  share wait queue at most %0d entries, %0d loads in the cycle of a take",
                 aside_max, aside_load_with_take);
        $display("  %0d takes from a place other than the first, %0d write-backs",
                 takes_above_first, bank_writes);
        require(bank_writes > 20, "over 20 write-backs from the bank model");
        require(busy_cycles > 1000, "tenant 9 busy for over 1,000 cycles");
        require(busy_skips > 100, "over 100 offers held back for a busy tenant");
        require(flood_stepped_aside > 0, "a flood request set aside");
        if (flood_pushed_while_aside != 0) begin
          $display("ERROR the bank pushed %0d flood requests while one waited in the share queue",
                   flood_pushed_while_aside);
          errors++;
        end
        if (stage_held_cycles != 0) begin
          $display("ERROR a share-refused request held the translate stage for %0d cycles",
                   stage_held_cycles);
          errors++;
        end
      end
      "tenant_park_busy": test_tenant_park_busy();
      default: begin
        $display("ERROR unknown test %s", test_name);
        errors++;
      end
    endcase

    check_reports();
    errors += u_lane_mem.errors + u_walk_mem.errors;
    if (accessed_hold_permille != 0) begin
      $display("accessed-bit reports held for %0d cycles, HBM accesses at most %0d ahead",
               accessed_held_cycles, hbm_ahead_max);
      require(hbm_ahead_max == REPORTS_WAITING, "a full accessed-bit report queue in the lane");
    end
    if (bias_only_percent != 0) begin
      $display("%0d bias-only answers, %0d of them err", bias_only_answers, bias_only_errors);
      if (bias_only_answers == 0) begin
        $display("ERROR no bias-only read was answered");
        errors++;
      end
    end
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
