// Migration engine testbench: lanes, banks, tracker, allocator, remap port and memory as models
module tb_mig;
  import akm_pkg::*;

  localparam bit [21:0] REMAP_BASE = 22'h00400;
  localparam bit [21:0] FIRST_FRAME = 22'h02000;
  localparam int FRAMES = 96;
  localparam int LANES = NUM_BANKS;

  // Memory line key: bit 32 set for DDR5 (flat line), clear for HBM (HBM line)
  typedef bit [32:0] key_t;

  typedef struct {
    akm_mem_req_t req;
    longint due;
    key_t key;
  } mem_pending_t;

  typedef struct {
    bit write;
    bit [31:0] line;
    bit [DATA_W-1:0] data;
    longint ready_at;
    int state;
    bit hit;
    bit [MIG_SLOT_W-1:0] slot;
    bit proceed;
    int colour;
    int parts;
    bit slow_dest;
  } access_t;

  typedef struct {
    int id;
    key_t key;
    bit write;
    longint due;
    bit [21:0] frame;
    bit to_frame;
  } lane_op_t;

  localparam int WAITING = 0;
  localparam int LOOKED_UP = 1;
  localparam int PARKED = 2;
  localparam int ROUTED = 3;

  logic clk;
  logic rst_n;
  longint cycle;
  longint cycle_limit;
  string test_name;
  int errors;

  akm_cfg_if cfg ();
  akm_mig_lookup_if lookup[NUM_BANKS] ();
  akm_shootdown_if shootdown ();
  akm_wbb_query_if wbb[NUM_BANKS] ();
  akm_candidate_if cand ();
  akm_frame_if frame ();
  akm_mem_if mem ();
  akm_tier_stat_if stat ();
  akm_fault_if fault ();
  akm_flip_if flip_port[NUM_BANKS] ();
  akm_flip_ctrl_if flip_ctrl ();

  // Lane and bank ports as arrays, so that loops can index them
  logic lk_valid[LANES];
  logic [PAGE_W-1:0] lk_page[LANES];
  logic [LINE_IN_PAGE_W-1:0] lk_line[LANES];
  logic lk_write[LANES];
  logic lk_wdone_valid[LANES];
  logic [MIG_SLOT_W-1:0] lk_wdone_slot[LANES];
  logic [LINE_IN_PAGE_W-1:0] lk_wdone_line[LANES];
  logic [1:0] lk_epoch_busy[LANES];
  logic an_hit[LANES];
  logic [MIG_SLOT_W-1:0] an_slot[LANES];
  logic an_read_dest[LANES];
  logic an_write_both[LANES];
  logic an_write_wait[LANES];
  akm_remap_entry_t an_dest[LANES];
  logic an_wake[LANES];
  logic an_epoch[LANES];
  logic wq_valid[LANES];
  logic [LINE_ADDR_W-1:0] wq_line[LANES];
  logic wq_busy[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lookup[lane].valid = lk_valid[lane];
    assign lookup[lane].page = lk_page[lane];
    assign lookup[lane].line_in_page = lk_line[lane];
    assign lookup[lane].write = lk_write[lane];
    assign lookup[lane].wdone_valid = lk_wdone_valid[lane];
    assign lookup[lane].wdone_slot = lk_wdone_slot[lane];
    assign lookup[lane].wdone_line_in_page = lk_wdone_line[lane];
    assign lookup[lane].epoch_busy = lk_epoch_busy[lane];
    assign an_hit[lane] = lookup[lane].hit;
    assign an_slot[lane] = lookup[lane].slot;
    assign an_read_dest[lane] = lookup[lane].read_dest;
    assign an_write_both[lane] = lookup[lane].write_both;
    assign an_write_wait[lane] = lookup[lane].write_wait;
    assign an_dest[lane] = lookup[lane].dest;
    assign an_wake[lane] = lookup[lane].wake;
    assign an_epoch[lane] = lookup[lane].epoch;
    assign wq_valid[lane] = wbb[lane].valid;
    assign wq_line[lane] = wbb[lane].line;
    assign wbb[lane].busy = wq_busy[lane];
  end

  akm_mig dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .lookup(lookup),
      .shootdown(shootdown),
      .wbb(wbb),
      .cand(cand),
      .frame(frame),
      .mem(mem),
      .stat(stat),
      .fault(fault),
      .flip(flip_port),
      .flip_ctrl(flip_ctrl)
  );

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

  // ---------------------------------------------------------------- memory
  bit [DATA_W-1:0] store[key_t];
  bit read_error_key[key_t];
  bit write_error_key[key_t];
  int unsigned min_latency = 20;
  int unsigned max_latency = 80;
  int unsigned stall_percent = 10;

  function automatic key_t ddr_key(input bit [31:0] line);
    return {1'b1, line};
  endfunction

  function automatic key_t hbm_key(input bit [21:0] frame_number, input bit [5:0] index);
    return {1'b0, 4'b0, frame_number, index};
  endfunction

  function automatic key_t home_key(input akm_remap_entry_t entry, input bit [31:0] line);
    return entry.in_hbm ? hbm_key(entry.frame, line[5:0]) : ddr_key(line);
  endfunction

  function automatic bit [DATA_W-1:0] peek(input key_t key);
    return store.exists(key) ? store[key] : '0;
  endfunction

  function automatic key_t table_key(input bit [25:0] page);
    bit [33:0] addr;
    addr = (34'(REMAP_BASE) << 12) + (34'(page) << 2);
    return {1'b0, 4'b0, addr[33:6]};
  endfunction

  function automatic akm_remap_entry_t table_entry(input bit [25:0] page);
    bit [DATA_W-1:0] line;
    line = peek(table_key(page));
    return line[32*page[3:0]+:32];
  endfunction

  function automatic void set_table_entry(input bit [25:0] page, input akm_remap_entry_t entry);
    bit [DATA_W-1:0] line;
    line = peek(table_key(page));
    line[32*page[3:0]+:32] = entry;
    store[table_key(page)] = line;
  endfunction

  function automatic bit [DATA_W-1:0] random_data();
    bit [DATA_W-1:0] data;
    for (int word = 0; word < DATA_W / 32; word++) begin
      data[32*word+:32] = $urandom();
    end
    return data;
  endfunction

  // Table write held by the remap unit model, from its acceptance to write_done
  bit write_pending;
  bit [25:0] write_page_held;

  // The engine's own memory source
  mem_pending_t mem_pending[$];
  bit mem_busy[key_t];
  int unsigned copy_reads;
  int unsigned copy_writes;
  int unsigned table_reads;
  longint table_read_cycles[key_t][$];
  bit table_read_by_flip[key_t][$];
  bit [DATA_W-1:0] hbm_written[key_t];

  function automatic void mem_accept(input akm_mem_req_t req);
    mem_pending_t entry;
    bit hbm;
    hbm = (req.port < NUM_HBM_PORTS);
    if (req.port >= NUM_MEM_PORTS) begin
      $display("ERROR mem: port %0d out of range", req.port);
      errors++;
    end
    if (req.addr[5:0] != 0 || (req.write && req.strb != '1)) begin
      $display("ERROR mem: request %h not a whole aligned line", req.addr);
      errors++;
    end
    if (hbm) begin
      bit [27:0] hbm_line;
      hbm_line = req.addr[33:6];
      if (req.addr[37:34] != 0 || int'(hbm_line[1:0] ^ hbm_line[7:6]) != int'(req.port)) begin
        $display("ERROR mem: HBM address %h on port %0d", req.addr, req.port);
        errors++;
      end
      entry.key = {1'b0, 4'b0, hbm_line};
    end else begin
      bit [31:0] line;
      line = req.addr[37:6];
      if (4 + int'(line[0] ^ line[6] ^ line[12]) != int'(req.port)) begin
        $display("ERROR mem: DDR address %h on port %0d", req.addr, req.port);
        errors++;
      end
      entry.key = ddr_key(line);
    end
    if (mem_busy.exists(entry.key)) begin
      $display("ERROR mem: second access to line %h while one is in flight", entry.key);
      errors++;
    end
    if (write_pending && table_key(write_page_held) == entry.key) begin
      $display("ERROR mem: read of table line %h while the table write of page %h is in flight",
               entry.key, write_page_held);
      errors++;
    end
    mem_busy[entry.key] = 1'b1;
    entry.req = req;
    entry.due = cycle + longint'($urandom_range(max_latency, min_latency));
    mem_pending.push_back(entry);
    if (!req.write && hbm && req.addr[33:12] >= REMAP_BASE &&
        req.addr[33:12] < REMAP_BASE + 22'h10000) begin
      table_reads++;
      table_read_cycles[entry.key].push_back(cycle);
      table_read_by_flip[entry.key].push_back(req.tag[akm_mig_pkg::TAG_FLIP_BIT]);
    end else if (req.write) begin
      copy_writes++;
    end else begin
      copy_reads++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (mem.req_valid === 1'b1) begin
        $display("ERROR mem: request while in reset");
        errors++;
      end
      mem_pending.delete();
      mem_busy.delete();
      mem.req_ready <= 1'b0;
      mem.rsp_valid <= 1'b0;
    end else begin
      int pick;
      if (mem.req_valid && mem.req_ready) begin
        mem_accept(mem.req);
      end
      pick = -1;
      foreach (mem_pending[index]) begin
        if (pick < 0 && mem_pending[index].due <= cycle) begin
          pick = index;
        end
      end
      if (pick >= 0) begin
        mem_pending_t entry;
        akm_mem_rsp_t rsp;
        entry = mem_pending[pick];
        mem_pending.delete(pick);
        mem_busy.delete(entry.key);
        rsp.write = entry.req.write;
        rsp.tag   = entry.req.tag;
        rsp.data  = '0;
        rsp.resp  = AXI_RESP_OKAY;
        if (entry.req.write) begin
          if (write_error_key.exists(entry.key)) begin
            rsp.resp = AXI_RESP_SLVERR;
          end else begin
            store[entry.key] = entry.req.data;
            if (!entry.key[32]) begin
              hbm_written[entry.key] = entry.req.data;
            end
          end
        end else if (read_error_key.exists(entry.key)) begin
          rsp.resp = AXI_RESP_SLVERR;
        end else begin
          rsp.data = peek(entry.key);
        end
        mem.rsp_valid <= 1'b1;
        mem.rsp <= rsp;
      end else begin
        mem.rsp_valid <= 1'b0;
      end
      mem.req_ready <= ($urandom_range(99) >= stall_percent);
    end
  end

  // ------------------------------------------------------- pages and homes
  akm_remap_entry_t home[bit [25:0]];
  akm_remap_entry_t home_before[bit [25:0]];
  longint home_since[bit [25:0]];
  bit [DATA_W-1:0] ref_data[bit [31:0]];
  bit [DATA_W-1:0] done_data[bit [31:0]];
  bit [25:0] pages[$];

  function automatic akm_remap_entry_t home_of(input bit [25:0] page);
    return home.exists(page) ? home[page] : '0;
  endfunction

  // The entry a lane translates with in a lookup cycle: a commit's shootdown
  // applies to lookups after its cycle
  function automatic akm_remap_entry_t home_at(input bit [25:0] page, input longint when);
    if (home_since.exists(page) && when < home_since[page]) begin
      return home_before[page];
    end
    return home_of(page);
  endfunction

  function automatic void init_page(input bit [25:0] page, input bit in_hbm,
                                    input bit [21:0] frame_number, input bit [3:0] tenant,
                                    input bit bias);
    akm_remap_entry_t entry;
    entry = '0;
    entry.bias_dev = bias;
    if (in_hbm) begin
      entry.in_hbm = 1'b1;
      entry.frame  = frame_number;
      entry.tenant = tenant;
    end
    set_table_entry(page, entry);
    home[page] = entry;
    for (int index = 0; index < LINES_PER_PAGE; index++) begin
      bit [31:0] line;
      line = {page, 6'(index)};
      ref_data[line] = random_data();
      done_data[line] = ref_data[line];
      store[home_key(entry, line)] = ref_data[line];
    end
    pages.push_back(page);
  endfunction

  // ----------------------------------------------------------------- lanes
  access_t accesses[int];
  int lane_list[LANES][$];
  int line_owner[bit [31:0]];
  bit wbb_held[bit [31:0]];
  lane_op_t lane_ops[$];
  int lookup_id[LANES];
  int answer_id[LANES];
  int wdone_queue[LANES][$];
  int colour_count[2];
  int frame_inflight[bit [21:0]];
  int next_id;
  int unsigned lane_min_latency = 20;
  int unsigned lane_max_latency = 80;
  int unsigned slow_dest_latency = 0;
  bit wake_seen;
  int unsigned answers_source;
  int unsigned answers_both;
  int unsigned answers_wait;
  int unsigned answers_dest;
  int unsigned lane_reads_checked;
  int unsigned wbb_busy_answers;
  int unsigned first_cycle_lookups;

  function automatic bit [25:0] page_of_line(input bit [31:0] line);
    return line[31:6];
  endfunction

  // A bank keeps one access per line in flight
  function automatic int create_access(input bit [31:0] line, input bit write,
                                       input int unsigned stall);
    access_t access;
    int id;
    if (line_owner.exists(line)) begin
      return -1;
    end
    id = next_id++;
    access.write = write;
    access.line = line;
    access.data = write ? random_data() : '0;
    access.ready_at = cycle + longint'(stall);
    access.state = WAITING;
    access.hit = 1'b0;
    access.slot = '0;
    access.proceed = 1'b0;
    access.colour = -1;
    access.parts = 0;
    access.slow_dest = 1'b0;
    accesses[id] = access;
    lane_list[bank_of(line)].push_back(id);
    line_owner[line] = id;
    if (write) begin
      ref_data[line] = access.data;
      wbb_held[line] = 1'b1;
    end
    return id;
  endfunction

  function automatic void add_op(input int id, input key_t key, input bit write,
                                 input longint latency);
    lane_op_t op;
    op.id = id;
    op.key = key;
    op.write = write;
    op.due = cycle + latency;
    op.to_frame = !key[32];
    op.frame = key[27:6];
    if (op.to_frame) begin
      frame_inflight[op.frame] = frame_inflight.exists(op.frame) ? frame_inflight[op.frame] + 1 : 1;
    end
    lane_ops.push_back(op);
    accesses[id].parts++;
  endfunction

  function automatic void complete_access(input int id);
    access_t access;
    int lane;
    access = accesses[id];
    lane   = bank_of(access.line);
    if (access.colour >= 0) begin
      colour_count[access.colour]--;
    end
    if (access.write) begin
      done_data[access.line] = access.data;
      wbb_held.delete(access.line);
      if (access.hit && access.proceed) begin
        wdone_queue[lane].push_back(id);
        return;
      end
    end
    line_owner.delete(access.line);
    accesses.delete(id);
  endfunction

  // Route an answered lookup the way a lane does
  function automatic void route(input int id, input bit hit, input bit [MIG_SLOT_W-1:0] slot,
                                input bit read_dest, input bit write_both, input bit write_wait,
                                input akm_remap_entry_t dest, input akm_remap_entry_t translated);
    access_t access;
    longint  latency;
    access = accesses[id];
    latency = longint'($urandom_range(lane_max_latency, lane_min_latency));
    accesses[id].hit = hit;
    accesses[id].slot = slot;
    if (hit && slot == MIG_SLOT_W'(MIG_FLIP_SLOT)) begin
      $display("ERROR lookup of line %h hit the flip slot", access.line);
      errors++;
    end
    if (!access.write) begin
      if (hit && read_dest) begin
        answers_dest++;
        add_op(id, home_key(dest, access.line), 1'b0, latency);
      end else begin
        add_op(id, home_key(translated, access.line), 1'b0, latency);
      end
      accesses[id].state = ROUTED;
      return;
    end
    if (hit && write_wait) begin
      answers_wait++;
      accesses[id].state = PARKED;
      lane_list[bank_of(access.line)].push_back(id);
      if (access.colour >= 0) begin
        colour_count[access.colour]--;
        accesses[id].colour = -1;
      end
      return;
    end
    accesses[id].proceed = hit;
    accesses[id].state   = ROUTED;
    add_op(id, home_key(translated, access.line), 1'b1, latency);
    if (hit && write_both) begin
      answers_both++;
      add_op(id, home_key(dest, access.line), 1'b1,
             (slow_dest_latency != 0) ? longint'(slow_dest_latency) : latency);
      slow_dest_latency = 0;
    end else if (hit) begin
      answers_source++;
    end
  endfunction

  function automatic void execute_op(input lane_op_t op);
    access_t access;
    access = accesses[op.id];
    if (op.to_frame) begin
      frame_inflight[op.frame]--;
    end
    if (op.write) begin
      store[op.key] = access.data;
    end else begin
      lane_reads_checked++;
      if (peek(op.key) !== ref_data[access.line]) begin
        $display("ERROR lane read of line %h from %h at %0d returned stale data", access.line,
                 op.key, cycle);
        errors++;
      end
    end
    accesses[op.id].parts--;
    if (accesses[op.id].parts == 0) begin
      complete_access(op.id);
    end
  endfunction

  bit [1:0] epoch_busy_drive;
  akm_remap_entry_t lookup_home[LANES];
  longint lookup_cycle[LANES];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lk_valid[lane] <= 1'b0;
        lk_page[lane] <= '0;
        lk_line[lane] <= '0;
        lk_write[lane] <= 1'b0;
        lk_wdone_valid[lane] <= 1'b0;
        lk_wdone_slot[lane] <= '0;
        lk_wdone_line[lane] <= '0;
        lk_epoch_busy[lane] <= '0;
      end
    end else begin
      bit wake_now;
      bit epoch_now;
      wake_now  = an_wake[0];
      epoch_now = an_epoch[0];
      for (int lane = 1; lane < LANES; lane++) begin
        if (an_wake[lane] !== wake_now || an_epoch[lane] !== epoch_now) begin
          $display("ERROR lanes see different wake or epoch values");
          errors++;
        end
      end

      for (int lane = 0; lane < LANES; lane++) begin
        // Answer of the lookup two edges back
        if (answer_id[lane] >= 0) begin
          route(answer_id[lane], an_hit[lane], an_slot[lane], an_read_dest[lane],
                an_write_both[lane], an_write_wait[lane], an_dest[lane], lookup_home[lane]);
        end
        answer_id[lane] = -1;
        // Colour of the lookup one edge back
        if (lookup_id[lane] >= 0) begin
          accesses[lookup_id[lane]].colour = int'(epoch_now);
          lookup_home[lane] =
              home_at(page_of_line(accesses[lookup_id[lane]].line), lookup_cycle[lane]);
          colour_count[int'(epoch_now)]++;
          answer_id[lane] = lookup_id[lane];
        end
        lookup_id[lane] = -1;
      end

      // Parked writes go back through translation after a wake
      if (wake_now) begin
        wake_seen = 1'b1;
        foreach (accesses[id]) begin
          if (accesses[id].state == PARKED) begin
            accesses[id].state = WAITING;
            accesses[id].ready_at = cycle + longint'($urandom_range(6, 1));
          end
        end
      end

      // Memory operations of the lanes
      for (int index = lane_ops.size() - 1; index >= 0; index--) begin
        if (lane_ops[index].due <= cycle) begin
          lane_op_t op;
          op = lane_ops[index];
          lane_ops.delete(index);
          execute_op(op);
        end
      end

      for (int lane = 0; lane < LANES; lane++) begin
        int chosen;
        chosen = -1;
        foreach (lane_list[lane][index]) begin
          int id;
          id = lane_list[lane][index];
          if (chosen < 0 && accesses.exists(
                  id
              ) && accesses[id].state == WAITING && accesses[id].ready_at <= cycle) begin
            chosen = index;
          end
        end
        lk_valid[lane] <= 1'b0;
        if (chosen >= 0) begin
          int id;
          id = lane_list[lane][chosen];
          lane_list[lane].delete(chosen);
          lookup_id[lane] = id;
          accesses[id].state = LOOKED_UP;
          lookup_cycle[lane] = cycle + 1;
          lk_valid[lane] <= 1'b1;
          lk_page[lane]  <= page_of_line(accesses[id].line);
          lk_line[lane]  <= accesses[id].line[5:0];
          lk_write[lane] <= accesses[id].write;
        end
        lk_wdone_valid[lane] <= 1'b0;
        if (wdone_queue[lane].size() != 0) begin
          int id;
          id = wdone_queue[lane].pop_front();
          lk_wdone_valid[lane] <= 1'b1;
          lk_wdone_slot[lane]  <= accesses[id].slot;
          lk_wdone_line[lane]  <= accesses[id].line[5:0];
          line_owner.delete(accesses[id].line);
          accesses.delete(id);
        end
        lk_epoch_busy[lane] <= {colour_count[1] != 0, colour_count[0] != 0};
      end
    end
  end

  // Banks answer write-back buffer queries
  always @(posedge clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bit busy;
      busy = rst_n && wq_valid[bank] && wbb_held.exists(wq_line[bank]);
      if (rst_n && wq_valid[bank] && bank_of(wq_line[bank]) != 2'(bank)) begin
        $display("ERROR query of line %h at bank %0d", wq_line[bank], bank);
        errors++;
      end
      if (busy) begin
        wbb_busy_answers++;
      end
      wq_busy[bank] <= busy;
    end
  end

  // ------------------------------------------------------ candidate queues
  bit [25:0] cand_queue[NUM_TENANTS][$];
  // Candidates popped and not yet committed, dropped or aborted
  int popped[bit [29:0]];
  longint pop_cycle[NUM_TENANTS][$];
  int unsigned pops;
  int unsigned drops_reported;
  int unsigned dropped_count;
  bit [25:0] dropped_pages[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        cand_queue[tenant].delete();
      end
    end else begin
      if (cand.pop_valid) begin
        int tenant;
        tenant = int'(cand.pop_tenant);
        if (cand_queue[tenant].size() == 0) begin
          $display("ERROR pop of tenant %0d with an empty queue", tenant);
          errors++;
        end else begin
          bit [29:0] key;
          key = {4'(tenant), cand_queue[tenant].pop_front()};
          popped[key] = popped.exists(key) ? popped[key] + 1 : 1;
          pop_cycle[tenant].push_back(cycle);
          pops++;
        end
      end
      if (cand.drop_valid) begin
        if (!resolve({cand.drop_tenant, cand.drop_page})) begin
          $display("ERROR drop of page %h tenant %0d that was not popped", cand.drop_page,
                   cand.drop_tenant);
          errors++;
        end
        dropped_pages.push_back(cand.drop_page);
        drops_reported++;
      end
      if (stat.mig_dropped) begin
        dropped_count++;
      end
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      cand.head_valid[tenant] <= rst_n && (cand_queue[tenant].size() != 0);
      cand.head_page[tenant]  <= (cand_queue[tenant].size() != 0) ? cand_queue[tenant][0] : '0;
    end
  end

  function automatic bit resolve(input bit [29:0] key);
    if (!popped.exists(key)) begin
      return 1'b0;
    end
    popped[key]--;
    if (popped[key] == 0) begin
      popped.delete(key);
    end
    return 1'b1;
  endfunction

  function automatic void push_candidate(input int tenant, input bit [25:0] page);
    cand_queue[tenant].push_back(page);
  endfunction

  // ------------------------------------------------------- frame allocator
  bit [21:0] free_list[$];
  int held[NUM_TENANTS];
  int quota[NUM_TENANTS];
  int owner_tenant[bit [21:0]];
  bit [25:0] owner_page[bit [21:0]];
  bit take_pending;
  longint take_due;
  bit [21:0] take_frame_next;
  bit take_err_next;
  int unsigned take_latency_min = 5;
  int unsigned take_latency_max = 40;
  bit take_fail_once;
  int unsigned frees;
  int unsigned free_ready_percent = 70;
  bit [21:0] demote_frames[$];
  bit [25:0] demote_pages[$];
  int demote_tenants[$];
  int unsigned demotes_taken;
  bit quota_drop_enable;
  int quota_wait_cycles[NUM_TENANTS];
  int unsigned quota_drops_sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      take_pending = 1'b0;
      frame.take_done <= 1'b0;
      frame.take_err <= 1'b0;
      frame.take_frame <= '0;
      frame.free_ready <= 1'b0;
      frame.demote_valid <= 1'b0;
      frame.avail <= '0;
      frame.quota_drop <= '0;
    end else begin
      frame.take_done <= 1'b0;
      frame.take_err  <= 1'b0;
      if (frame.take_valid) begin
        int tenant;
        tenant = int'(frame.take_tenant);
        if (!frame.avail[tenant] || take_pending || free_list.size() == 0) begin
          $display("ERROR take for tenant %0d without a frame available", tenant);
          errors++;
        end else begin
          take_pending = 1'b1;
          take_due = cycle + longint'($urandom_range(take_latency_max, take_latency_min));
          take_frame_next = free_list.pop_front();
          take_err_next = take_fail_once;
          take_fail_once = 1'b0;
          held[tenant]++;
          owner_tenant[take_frame_next] = tenant;
          owner_page[take_frame_next]   = frame.take_page;
        end
      end
      if (take_pending && take_due <= cycle) begin
        take_pending = 1'b0;
        frame.take_done  <= 1'b1;
        frame.take_err   <= take_err_next;
        frame.take_frame <= take_frame_next;
        if (take_err_next) begin
          held[owner_tenant[take_frame_next]]--;
          owner_tenant.delete(take_frame_next);
        end
      end

      if (frame.free_valid && frame.free_ready) begin
        bit [21:0] number;
        number = frame.free_frame;
        if (!owner_tenant.exists(number) || owner_tenant[number] != int'(frame.free_tenant)) begin
          $display("ERROR free of frame %h for tenant %0d that does not hold it", number,
                   frame.free_tenant);
          errors++;
        end else begin
          held[owner_tenant[number]]--;
          owner_tenant.delete(number);
        end
        if (frame_inflight.exists(number) && frame_inflight[number] != 0) begin
          $display("ERROR frame %h freed with %0d lane accesses still routed to it", number,
                   frame_inflight[number]);
          errors++;
        end
        free_list.push_back(number);
        frees++;
      end
      frame.free_ready <= ($urandom_range(99) < free_ready_percent);

      if (frame.demote_valid && frame.demote_ready) begin
        void'(demote_frames.pop_front());
        void'(demote_pages.pop_front());
        void'(demote_tenants.pop_front());
        demotes_taken++;
      end
      frame.demote_valid <= 1'b0;
      if (demote_frames.size() != 0 && !(frame.demote_valid && frame.demote_ready)) begin
        frame.demote_valid  <= 1'b1;
        frame.demote_frame  <= demote_frames[0];
        frame.demote_page   <= demote_pages[0];
        frame.demote_tenant <= 4'(demote_tenants[0]);
      end

      frame.quota_drop <= '0;
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        frame.avail[tenant] <= !take_pending && !frame.take_valid && (free_list.size() != 0) &&
            (held[tenant] < quota[tenant]);
        if (frame.quota_wait[tenant] && held[tenant] >= quota[tenant]) begin
          quota_wait_cycles[tenant]++;
        end else begin
          quota_wait_cycles[tenant] = 0;
        end
        if (quota_drop_enable && quota_wait_cycles[tenant] == 50) begin
          frame.quota_drop[tenant] <= 1'b1;
          quota_drops_sent++;
          quota_wait_cycles[tenant] = 0;
        end
      end
    end
  end

  function automatic void offer_demotion(input bit [21:0] number, input bit [25:0] page,
                                         input int tenant);
    demote_frames.push_back(number);
    demote_pages.push_back(page);
    demote_tenants.push_back(tenant);
  endfunction

  // ----------------------------------------------- table writes, shootdown
  longint write_due;
  akm_remap_entry_t write_entry_held;
  bit table_write_fail_once;
  bit write_fail_now;
  akm_remap_entry_t written[bit [25:0]];
  int unsigned table_write_latency_min = 20;
  int unsigned table_write_latency_max = 60;
  int unsigned promotions_seen[NUM_TENANTS];
  int unsigned demotions_seen[NUM_TENANTS];
  int unsigned promoted_pulses[NUM_TENANTS];
  int unsigned demoted_pulses[NUM_TENANTS];
  longint commit_cycle[bit [25:0]];
  longint write_sent_cycle[bit [25:0]];
  int unsigned commits;
  bit write_by_flip;
  bit written_flip[bit [25:0]];

  function automatic void check_entry(input bit [25:0] page, input akm_remap_entry_t entry);
    akm_remap_entry_t old;
    old = table_entry(page);
    if (entry.reserved != 0 || entry.bias_dev != old.bias_dev) begin
      $display("ERROR table write of page %h: %h does not keep bias of %h", page, entry, old);
      errors++;
    end
    if (old.in_hbm) begin
      if (entry.in_hbm || entry.frame != 0 || entry.tenant != 0) begin
        $display("ERROR demotion of page %h writes %h", page, entry);
        errors++;
      end
    end else if (!entry.in_hbm || !owner_tenant.exists(
            entry.frame
        ) || owner_page[entry.frame] != page ||
            owner_tenant[entry.frame] != int'(entry.tenant)) begin
      $display("ERROR promotion of page %h writes %h, not a frame taken for it", page, entry);
      errors++;
    end
  endfunction

  // Every line at the new home holds the last completed write
  function automatic void check_new_home(input bit [25:0] page, input akm_remap_entry_t entry);
    for (int index = 0; index < LINES_PER_PAGE; index++) begin
      bit [31:0] line;
      line = {page, 6'(index)};
      if (peek(home_key(entry, line)) !== done_data[line]) begin
        $display("ERROR commit of page %h: line %0d at the new home is not the page's data", page,
                 index);
        errors++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pending = 1'b0;
      shootdown.write_ready <= 1'b0;
      shootdown.write_done  <= 1'b0;
      shootdown.write_err   <= 1'b0;
      shootdown.shoot_ready <= 1'b0;
    end else begin
      shootdown.write_done <= 1'b0;
      shootdown.write_err  <= 1'b0;
      if (shootdown.write_valid && shootdown.write_ready) begin
        if (mem_busy.exists(table_key(shootdown.write_page))) begin
          $display("ERROR table write of page %h while a read of its table line is in flight",
                   shootdown.write_page);
          errors++;
        end
        write_by_flip = flip_write(shootdown.write_page, shootdown.write_entry);
        if (!write_by_flip) begin
          check_entry(shootdown.write_page, shootdown.write_entry);
        end
        write_sent_cycle[shootdown.write_page] = cycle;
        write_pending = 1'b1;
        write_page_held = shootdown.write_page;
        write_entry_held = shootdown.write_entry;
        write_due = cycle +
            longint'($urandom_range(table_write_latency_max, table_write_latency_min));
        write_fail_now = table_write_fail_once;
        table_write_fail_once = 1'b0;
      end
      if (write_pending && write_due <= cycle) begin
        write_pending = 1'b0;
        shootdown.write_done <= 1'b1;
        shootdown.write_err  <= write_fail_now;
        if (write_fail_now && write_by_flip) begin
          flip_write_failed = 1'b1;
        end
        if (!write_fail_now) begin
          set_table_entry(write_page_held, write_entry_held);
          written[write_page_held] = write_entry_held;
          written_flip[write_page_held] = write_by_flip;
        end
      end
      shootdown.write_ready <= !write_pending && ($urandom_range(3) != 0);

      if (shootdown.shoot_valid && shootdown.shoot_ready) begin
        bit [25:0] page;
        page = shootdown.shoot_page;
        if (!written.exists(page)) begin
          $display("ERROR shootdown of page %h without a completed table write", page);
          errors++;
        end else if (written_flip[page]) begin
          // The flip's fence drops and its wake pulses in this cycle
          if (!wake_seen_bank[0] || fence_seen[0]) begin
            $display("ERROR flip shootdown of page %h without its wake", page);
            errors++;
          end
          home_before[page] = home_of(page);
          home_since[page] = cycle + 1;
          home[page] = written[page];
          written.delete(page);
          written_flip.delete(page);
        end else begin
          check_new_home(page, written[page]);
          if (written[page].in_hbm) begin
            promotions_seen[written[page].tenant]++;
            if (!resolve({written[page].tenant, page})) begin
              $display("ERROR promotion of page %h for tenant %0d that was not popped", page,
                       written[page].tenant);
              errors++;
            end
          end else begin
            demotions_seen[
                owner_tenant.exists(home_of(page).frame)?owner_tenant[home_of(page).frame] : 0]++;
          end
          home_before[page] = home_of(page);
          home_since[page] = cycle + 1;
          home[page] = written[page];
          written.delete(page);
          commit_cycle[page] = cycle;
          commits++;
        end
      end
      shootdown.shoot_ready <= ($urandom_range(4) != 0);

      if (stat.promoted) begin
        promoted_pulses[stat.promoted_tenant]++;
      end
      if (stat.demoted) begin
        demoted_pulses[stat.demoted_tenant]++;
      end
    end
  end

  // ----------------------------------------------------------------- faults
  int unsigned faults;
  bit [31:0] fault_lines[$];

  always @(posedge clk) begin
    if (rst_n && fault.valid && fault.fault.kind != FLT_FLIP_ERR) begin
      if (fault.fault.kind != FLT_COPY_ERR || fault.fault.source != FSRC_MIG ||
          fault.fault.line[5:0] != 0) begin
        $display("ERROR fault %p is not a COPY_ERR from the engine at a page's first line",
                 fault.fault);
        errors++;
      end
      fault_lines.push_back(fault.fault.line);
      void'(resolve({fault.fault.tenant, fault.fault.line[31:6]}));
      faults++;
    end
  end

  // ------------------------------------------------------------ bias flips
  // Banks ask for host bias, hold a request until it is taken and ask again
  // after the next wake when it was refused. Control sends FLIP_CMD and
  // answers drains. The model keeps every pending flip (entries 0 to 15 for
  // the tenants, 16 for control) and the flip that runs.
  localparam int CONTROL_ENTRY = NUM_TENANTS;

  typedef struct {
    bit valid;
    bit [25:0] page;
    bit to_device;
    bit software;
    // A FLIP_CMD taken while a flip of its page and side ran is merged into
    // that flip or kept here, and the wake's cmd_done tells which
    bit maybe_merged;
    int tenant;
    longint accepted;
  } flip_entry_t;

  logic bank_req_valid[LANES];
  logic [PAGE_W-1:0] bank_req_page[LANES];
  logic [TENANT_W-1:0] bank_req_tenant[LANES];
  logic bank_req_ready[LANES];
  logic bank_req_refused[LANES];
  logic fence_seen[LANES];
  logic [PAGE_W-1:0] fence_page_seen[LANES];
  logic wake_seen_bank[LANES];
  logic wake_failed_seen[LANES];
  logic wake_to_device_seen[LANES];

  for (genvar bank = 0; bank < LANES; bank++) begin : g_flip
    assign flip_port[bank].req_valid = bank_req_valid[bank];
    assign flip_port[bank].req_page = bank_req_page[bank];
    assign flip_port[bank].req_tenant = bank_req_tenant[bank];
    assign bank_req_ready[bank] = flip_port[bank].req_ready;
    assign bank_req_refused[bank] = flip_port[bank].req_refused;
    assign fence_seen[bank] = flip_port[bank].fence_valid;
    assign fence_page_seen[bank] = flip_port[bank].fence_page;
    assign wake_seen_bank[bank] = flip_port[bank].wake;
    assign wake_failed_seen[bank] = flip_port[bank].wake_failed;
    assign wake_to_device_seen[bank] = flip_port[bank].wake_to_device;
  end

  bit bank_want[LANES];
  bit [25:0] bank_want_page[LANES];
  int bank_want_tenant[LANES];
  longint bank_taken_cycle[LANES];
  longint bank_asked_cycle[LANES];
  bit bank_refused[LANES];
  bit bank_reask[LANES];
  bit [25:0] bank_refused_page[LANES];
  int bank_refused_tenant[LANES];
  longint bank_refused_cycle[LANES];
  bit cmd_want;
  bit [25:0] cmd_want_page;
  bit cmd_want_to_device;
  int cmd_want_tenant;
  bit cmd_finished;
  bit cmd_failed;
  longint cmd_taken_cycle;
  int unsigned drain_ready_percent = 60;
  int unsigned drain_min_latency = 20;
  int unsigned drain_max_latency = 200;

  flip_entry_t flip_pending[NUM_TENANTS + 1];
  bit flip_running;
  bit flip_known;
  flip_entry_t flip_run;
  bit flip_fenced;
  bit flip_drain_asked;
  bit flip_drained;
  bit flip_redrain_asked;
  bit flip_redrained;
  bit flip_failed;
  bit flip_write_failed;
  bit flip_wrote;
  bit flip_bias_at_start;
  bit drain_pending;
  longint drain_due;
  int unsigned flips_started;
  int unsigned flips_ended;
  int unsigned flips_changed;
  int unsigned flips_unchanged;
  int unsigned flip_faults;
  int unsigned drains;
  int unsigned redrains;
  int unsigned merges;
  int unsigned refusals;
  int unsigned flip_writes;
  int unsigned wakes_failed;
  longint fence_rise[$];
  bit [25:0] fence_pages[$];
  int fence_tenants[$];
  longint flip_end_cycle[$];
  bit [25:0] wake_pages[$];
  bit wake_failed_log[$];
  bit wake_to_device_log[$];
  longint drain_cycles[$];
  bit drain_directions[$];
  longint flip_wait_total;
  longint flip_wait_max;
  bit fence_was;

  function automatic bit table_bias(input bit [25:0] page);
    akm_remap_entry_t entry;
    entry = table_entry(page);
    return entry.bias_dev;
  endfunction

  function automatic void clear_flip_model();
    foreach (flip_pending[index]) begin
      flip_pending[index].valid = 1'b0;
      flip_pending[index].maybe_merged = 1'b0;
    end
    flip_running = 1'b0;
    flip_known = 1'b0;
    flip_fenced = 1'b0;
    flip_drain_asked = 1'b0;
    flip_drained = 1'b0;
    flip_redrain_asked = 1'b0;
    flip_redrained = 1'b0;
    flip_failed = 1'b0;
    flip_write_failed = 1'b0;
    flip_wrote = 1'b0;
  endfunction

  function automatic bit pending_flips_empty();
    foreach (flip_pending[index]) begin
      if (flip_pending[index].valid) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A pending or running flip that a request of this page and side joins
  function automatic bit merge_target(input bit [25:0] page, input bit to_device);
    if (flip_running && flip_known && flip_run.page == page && flip_run.to_device == to_device) begin
      return 1'b1;
    end
    foreach (flip_pending[index]) begin
      if (flip_pending[index].valid && flip_pending[index].page == page &&
          flip_pending[index].to_device == to_device) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The running flip's entry, once its direction or tenant is known
  function automatic void flip_take_entry(input int index);
    flip_run = flip_pending[index];
    flip_pending[index].valid = 1'b0;
    flip_known = 1'b1;
    flip_wait_total += cycle - flip_run.accepted;
    if (cycle - flip_run.accepted > flip_wait_max) begin
      flip_wait_max = cycle - flip_run.accepted;
    end
    fence_tenants.push_back(flip_run.tenant);
  endfunction

  // Two pending flips of the fenced page exist only in opposite directions
  function automatic void flip_settle(input int by_direction, input int by_tenant);
    int found;
    int count;
    if (flip_known) begin
      return;
    end
    count = 0;
    found = -1;
    foreach (flip_pending[index]) begin
      if (flip_pending[index].valid && flip_pending[index].page == fence_pages[$] &&
          (by_direction < 0 || int'(flip_pending[index].to_device) == by_direction) &&
          (by_tenant < 0 || flip_pending[index].tenant == by_tenant)) begin
        count++;
        found = index;
      end
    end
    if (count == 1) begin
      flip_take_entry(found);
    end else if (count == 0) begin
      $display("ERROR flip of page %h matches no pending flip", fence_pages[$]);
      errors++;
    end
  endfunction

  // A request of a tenant whose own pending flip of the fenced page may be
  // the running one. Kept, the tenant's entry was free, so that entry runs.
  // Refused, the entry still holds the page, so the other one runs.
  function automatic void flip_settle_by_request(input int tenant, input bit refused);
    int found;
    if (refused) begin
      found = -1;
      foreach (flip_pending[index]) begin
        if (index != tenant && flip_pending[index].valid &&
            flip_pending[index].page == fence_pages[$]) begin
          found = index;
        end
      end
      if (found < 0) begin
        $display("ERROR refusal of tenant %0d leaves no pending flip of page %h to run", tenant,
                 fence_pages[$]);
        errors++;
      end else begin
        flip_take_entry(found);
      end
    end else begin
      flip_take_entry(tenant);
    end
  endfunction

  function automatic void flip_fence(input bit [25:0] page);
    int count;
    int found;
    fence_rise.push_back(cycle);
    fence_pages.push_back(page);
    flips_started++;
    if (flip_running) begin
      $display("ERROR fence for page %h at %0d while a flip runs", page, cycle);
      errors++;
    end
    count = 0;
    found = -1;
    foreach (flip_pending[index]) begin
      if (flip_pending[index].valid && flip_pending[index].page == page) begin
        count++;
        found = index;
      end
    end
    flip_running = 1'b1;
    flip_fenced = 1'b1;
    flip_known = 1'b0;
    flip_bias_at_start = table_bias(page);
    if (count == 0 || count > 2) begin
      $display("ERROR fence for page %h at %0d with %0d pending flips of it", page, cycle, count);
      errors++;
      flip_run.valid = 1'b1;
      flip_run.page = page;
      flip_run.software = 1'b0;
      flip_known = 1'b1;
    end else if (count == 1) begin
      flip_take_entry(found);
    end
  endfunction

  function automatic void bank_taken(input int bank, input bit refused);
    bit [25:0] page;
    int tenant;
    page = bank_req_page[bank];
    tenant = int'(bank_req_tenant[bank]);
    bank_want[bank] = 1'b0;
    bank_taken_cycle[bank] = cycle;
    if (flip_running && !flip_known && !merge_target(page, 1'b0) && flip_pending[tenant].valid &&
        flip_pending[tenant].page == fence_pages[$]) begin
      flip_settle_by_request(tenant, refused);
    end
    if (refused) begin
      refusals++;
      if (merge_target(page, 1'b0) || !flip_pending[tenant].valid) begin
        $display("ERROR bank %0d request of tenant %0d for page %h refused, %s", bank, tenant,
                 page, merge_target(page, 1'b0) ? "though a flip of it is pending or running" :
                 "though the tenant holds no pending flip");
        errors++;
      end
      if (bank_refused[bank]) begin
        $display("ERROR bank %0d holds two refused requests", bank);
        errors++;
      end
      bank_refused[bank] = 1'b1;
      bank_reask[bank] = 1'b0;
      bank_refused_page[bank] = page;
      bank_refused_tenant[bank] = tenant;
      bank_refused_cycle[bank] = cycle;
    end else if (merge_target(page, 1'b0)) begin
      merges++;
    end else if (!flip_pending[tenant].valid) begin
      flip_pending[tenant].valid = 1'b1;
      flip_pending[tenant].page = page;
      flip_pending[tenant].to_device = 1'b0;
      flip_pending[tenant].software = 1'b0;
      flip_pending[tenant].maybe_merged = 1'b0;
      flip_pending[tenant].tenant = tenant;
      flip_pending[tenant].accepted = cycle;
    end else begin
      $display("ERROR bank %0d request for page %h kept while tenant %0d holds page %h", bank,
               page, tenant, flip_pending[tenant].page);
      errors++;
    end
  endfunction

  function automatic void cmd_taken();
    bit [25:0] page;
    bit to_device;
    int matched;
    bit running_match;
    page = flip_ctrl.cmd_page;
    to_device = flip_ctrl.cmd_to_device;
    cmd_want = 1'b0;
    cmd_taken_cycle = cycle;
    matched = -1;
    for (int index = 0; index < NUM_TENANTS; index++) begin
      if (!to_device && flip_pending[index].valid && flip_pending[index].page == page) begin
        matched = index;
      end
    end
    running_match = flip_running && flip_known && !flip_run.software && flip_run.page == page &&
        flip_run.to_device == to_device;
    if (running_match || matched >= 0) begin
      merges++;
    end
    if (matched >= 0) begin
      if (running_match) begin
        flip_pending[matched].maybe_merged = 1'b1;
      end else begin
        flip_pending[matched].software = 1'b1;
      end
    end else begin
      if (flip_pending[CONTROL_ENTRY].valid) begin
        $display("ERROR FLIP_CMD taken while control's flip of page %h is pending",
                 flip_pending[CONTROL_ENTRY].page);
        errors++;
      end
      flip_pending[CONTROL_ENTRY].valid = 1'b1;
      flip_pending[CONTROL_ENTRY].page = page;
      flip_pending[CONTROL_ENTRY].to_device = to_device;
      flip_pending[CONTROL_ENTRY].software = 1'b1;
      flip_pending[CONTROL_ENTRY].maybe_merged = running_match;
      flip_pending[CONTROL_ENTRY].tenant = int'(flip_ctrl.cmd_tenant);
      flip_pending[CONTROL_ENTRY].accepted = cycle;
    end
  endfunction

  // A flip ends at a wake: it set its bias, found it set, or failed
  function automatic void flip_end(input bit cmd_done_now, input bit cmd_err_now,
                                   input bit failed_now, input bit to_device_now,
                                   input bit [25:0] page_now);
    bit bias;
    bit maybe;
    int maybe_index;
    if (!flip_running || !flip_fenced) begin
      $display("ERROR wake at %0d without a fenced flip", cycle);
      errors++;
      return;
    end
    flip_settle(int'(to_device_now), -1);
    wake_pages.push_back(page_now);
    wake_failed_log.push_back(failed_now);
    wake_to_device_log.push_back(to_device_now);
    if (failed_now) begin
      wakes_failed++;
    end
    if (page_now != flip_run.page || to_device_now != flip_run.to_device ||
        failed_now != flip_failed) begin
      $display("ERROR wake of page %h: page %h, to device %0d, failed %0d, wanted %0d and %0d",
               flip_run.page, page_now, to_device_now, failed_now, flip_run.to_device,
               flip_failed);
      errors++;
    end
    bias = table_bias(flip_run.page);
    if (flip_failed) begin
      if (bias != flip_bias_at_start) begin
        $display("ERROR failed flip of page %h changed its bias", flip_run.page);
        errors++;
      end
      // A failed table write is drained back, a failed table read is not
      if (flip_write_failed != flip_redrained || (!flip_write_failed && flip_drain_asked)) begin
        $display("ERROR failed flip of page %h: table write failed %0d, drains %0d and %0d",
                 flip_run.page, flip_write_failed, flip_drain_asked, flip_redrained);
        errors++;
      end
    end else begin
      if (bias != flip_run.to_device) begin
        $display("ERROR flip of page %h ended with bias %0d, wanted %0d", flip_run.page, bias,
                 flip_run.to_device);
        errors++;
      end
      if (flip_drain_asked != flip_wrote || flip_drain_asked == (flip_bias_at_start == bias) ||
          flip_redrain_asked) begin
        $display("ERROR flip of page %h: drain %0d, table write %0d, bias %0d to %0d",
                 flip_run.page, flip_drain_asked, flip_wrote, flip_bias_at_start, bias);
        errors++;
      end
      if (flip_wrote) begin
        flips_changed++;
      end else begin
        flips_unchanged++;
      end
    end

    // A command that may have joined this flip
    maybe = 1'b0;
    maybe_index = -1;
    foreach (flip_pending[index]) begin
      if (flip_pending[index].valid && flip_pending[index].maybe_merged) begin
        maybe = 1'b1;
        maybe_index = index;
      end
    end
    if (cmd_done_now && !flip_run.software && maybe) begin
      flip_run.software = 1'b1;
      if (maybe_index == CONTROL_ENTRY) begin
        flip_pending[maybe_index].valid = 1'b0;
      end
      flip_pending[maybe_index].maybe_merged = 1'b0;
    end else if (maybe) begin
      if (maybe_index != CONTROL_ENTRY) begin
        flip_pending[maybe_index].software = 1'b1;
      end
      flip_pending[maybe_index].maybe_merged = 1'b0;
    end
    if (cmd_done_now != flip_run.software || cmd_err_now != (flip_run.software && flip_failed)) begin
      $display("ERROR flip end of page %h: cmd_done %0d cmd_err %0d, software %0d failed %0d",
               flip_run.page, cmd_done_now, cmd_err_now, flip_run.software, flip_failed);
      errors++;
    end
    if (cmd_done_now) begin
      cmd_finished = 1'b1;
      cmd_failed   = cmd_err_now;
    end
    flip_end_cycle.push_back(cycle);
    flip_running = 1'b0;
    flip_fenced = 1'b0;
    flip_known = 1'b0;
    flip_drain_asked = 1'b0;
    flip_drained = 1'b0;
    flip_redrain_asked = 1'b0;
    flip_redrained = 1'b0;
    flip_failed = 1'b0;
    flip_write_failed = 1'b0;
    flip_wrote = 1'b0;
    flips_ended++;

    // Refused banks ask again once they hold no other request
    for (int bank = 0; bank < LANES; bank++) begin
      if (bank_refused[bank] && bank_refused_cycle[bank] != cycle) begin
        bank_reask[bank] = 1'b1;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < LANES; bank++) begin
        if (bank_req_ready[bank] === 1'b1 || fence_seen[bank] === 1'b1 ||
            wake_seen_bank[bank] === 1'b1 || bank_req_refused[bank] === 1'b1) begin
          $display("ERROR flip port of bank %0d active in reset", bank);
          errors++;
        end
        bank_req_valid[bank]  <= 1'b0;
        bank_req_page[bank]   <= '0;
        bank_req_tenant[bank] <= '0;
      end
      if (flip_ctrl.cmd_ready === 1'b1 || flip_ctrl.drain_valid === 1'b1 ||
          flip_ctrl.cmd_done === 1'b1) begin
        $display("ERROR flip control port active in reset");
        errors++;
      end
      flip_ctrl.cmd_valid <= 1'b0;
      flip_ctrl.cmd_page <= '0;
      flip_ctrl.cmd_to_device <= 1'b0;
      flip_ctrl.cmd_tenant <= '0;
      flip_ctrl.drain_ready <= 1'b0;
      flip_ctrl.drain_done <= 1'b0;
      drain_pending = 1'b0;
      clear_flip_model();
      fence_was = 1'b0;
    end else begin
      bit wake_now;
      bit fence_now;
      wake_now  = wake_seen_bank[0];
      fence_now = fence_seen[0];
      for (int bank = 1; bank < LANES; bank++) begin
        if (wake_seen_bank[bank] !== wake_now || fence_seen[bank] !== fence_now ||
            ((fence_now || wake_now) && fence_page_seen[bank] !== fence_page_seen[0]) ||
            (wake_now && (wake_failed_seen[bank] !== wake_failed_seen[0] ||
                          wake_to_device_seen[bank] !== wake_to_device_seen[0]))) begin
          $display("ERROR banks see different fences or wakes");
          errors++;
        end
      end
      if (wake_failed_seen[0] === 1'b1 && !wake_now) begin
        $display("ERROR wake_failed without a wake at %0d", cycle);
        errors++;
      end

      // Fence first, because a request taken in the fence's first cycle
      // already finds its tenant's entry free
      if (fence_now && !fence_was) begin
        flip_fence(fence_page_seen[0]);
      end
      if (!wake_now && fence_was && !fence_now) begin
        $display("ERROR fence dropped at %0d without a wake", cycle);
        errors++;
      end
      if (wake_now && (fence_now || !fence_was)) begin
        $display("ERROR wake at %0d is not where the fence drops", cycle);
        errors++;
      end

      // FLIP_ERR arrives before the wake that ends its flip
      if (fault.valid && fault.fault.kind == FLT_FLIP_ERR) begin
        flip_faults++;
        if (flip_running && !flip_known) begin
          flip_settle(-1, int'(fault.fault.tenant));
        end
        // Both candidates can belong to the fault's tenant, and then the
        // running flip stays open until its wake
        if (!flip_running || !flip_fenced || fault.fault.source != FSRC_MIG ||
            fault.fault.line != {(flip_known ? flip_run.page : fence_pages[$]), 6'd0} ||
            (flip_known && int'(fault.fault.tenant) != flip_run.tenant)) begin
          $display("ERROR fault %p is not the running flip's FLIP_ERR", fault.fault);
          errors++;
        end
        flip_failed = 1'b1;
      end

      // Requests taken, then the wake, which answers requests of its own cycle
      for (int bank = 0; bank < LANES; bank++) begin
        if (bank_req_refused[bank] === 1'b1 && !(bank_req_valid[bank] && bank_req_ready[bank])) begin
          $display("ERROR refusal at bank %0d without a take", bank);
          errors++;
        end
        if (bank_req_valid[bank] && bank_req_ready[bank]) begin
          bank_taken(bank, bank_req_refused[bank]);
        end
      end
      if (flip_ctrl.cmd_valid && flip_ctrl.cmd_ready) begin
        cmd_taken();
      end
      if (wake_now) begin
        flip_end(flip_ctrl.cmd_done, flip_ctrl.cmd_err, wake_failed_seen[0],
                 wake_to_device_seen[0], fence_page_seen[0]);
      end else if (flip_ctrl.cmd_done === 1'b1) begin
        $display("ERROR cmd_done at %0d without a flip end", cycle);
        errors++;
      end
      fence_was = fence_now;

      for (int bank = 0; bank < LANES; bank++) begin
        if (!(bank_req_valid[bank] && !bank_req_ready[bank])) begin
          if (bank_reask[bank] && !bank_want[bank]) begin
            bank_reask[bank] = 1'b0;
            bank_refused[bank] = 1'b0;
            bank_want[bank] = 1'b1;
            bank_want_page[bank] = bank_refused_page[bank];
            bank_want_tenant[bank] = bank_refused_tenant[bank];
          end
          if (bank_want[bank]) begin
            bank_asked_cycle[bank] = cycle + 1;
          end
          bank_req_valid[bank]  <= bank_want[bank];
          bank_req_page[bank]   <= bank_want_page[bank];
          bank_req_tenant[bank] <= 4'(bank_want_tenant[bank]);
        end
      end
      if (!(flip_ctrl.cmd_valid && !flip_ctrl.cmd_ready)) begin
        flip_ctrl.cmd_valid <= cmd_want;
        flip_ctrl.cmd_page <= cmd_want_page;
        flip_ctrl.cmd_to_device <= cmd_want_to_device;
        flip_ctrl.cmd_tenant <= 4'(cmd_want_tenant);
      end

      // Drains: the flip's own, and after a failed table write one back
      flip_ctrl.drain_done <= 1'b0;
      if (flip_ctrl.drain_valid && flip_ctrl.drain_ready) begin
        if (flip_running && !flip_known) begin
          flip_settle(int'(flip_ctrl.drain_to_device), -1);
        end
        drain_cycles.push_back(cycle);
        drain_directions.push_back(flip_ctrl.drain_to_device);
        if (!fence_now || flip_ctrl.drain_page != fence_page_seen[0] || !flip_running) begin
          $display("ERROR drain of page %h (to device %0d) is not the fenced flip's",
                   flip_ctrl.drain_page, flip_ctrl.drain_to_device);
          errors++;
        end else if (!flip_drain_asked) begin
          drains++;
          if (flip_ctrl.drain_to_device != flip_run.to_device) begin
            $display("ERROR first drain of page %h goes to device %0d, the flip to %0d",
                     flip_ctrl.drain_page, flip_ctrl.drain_to_device, flip_run.to_device);
            errors++;
          end
        end else begin
          redrains++;
          if (!flip_write_failed || flip_redrain_asked || !flip_drained ||
              flip_ctrl.drain_to_device == flip_run.to_device) begin
            $display("ERROR second drain of page %h (to device %0d): write failed %0d",
                     flip_ctrl.drain_page, flip_ctrl.drain_to_device, flip_write_failed);
            errors++;
          end
          flip_redrain_asked = 1'b1;
        end
        flip_drain_asked = 1'b1;
        drain_pending = 1'b1;
        drain_due = cycle + longint'($urandom_range(drain_max_latency, drain_min_latency));
      end
      if (drain_pending && drain_due <= cycle) begin
        drain_pending = 1'b0;
        if (flip_redrain_asked) begin
          flip_redrained = 1'b1;
        end else begin
          flip_drained = 1'b1;
        end
        flip_ctrl.drain_done <= 1'b1;
      end
      flip_ctrl.drain_ready <= !drain_pending && ($urandom_range(99) < drain_ready_percent);
    end
  end

  // A flip's table write: the entry it read with only the bias changed, after the drain
  function automatic bit flip_write(input bit [25:0] page, input akm_remap_entry_t entry);
    akm_remap_entry_t wanted;
    if (!(fence_was && flip_running && flip_fenced && flip_known && page == flip_run.page)) begin
      return 1'b0;
    end
    wanted = table_entry(page);
    wanted.bias_dev = flip_run.to_device;
    if (entry != wanted || !flip_drained || flip_wrote) begin
      $display("ERROR flip table write of page %h: %h, wanted %h after a drain (drained %0d)",
               page, entry, wanted, flip_drained);
      errors++;
    end
    flip_wrote = 1'b1;
    flip_writes++;
    return 1'b1;
  endfunction

  task automatic soft_flip(input bit [25:0] page, input bit to_device, input int tenant);
    cmd_want = 1'b1;
    cmd_want_page = page;
    cmd_want_to_device = to_device;
    cmd_want_tenant = tenant;
    cmd_finished = 1'b0;
  endtask

  task automatic wait_soft_flip(input int limit);
    int waited;
    waited = 0;
    while ((cmd_want || !cmd_finished) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!cmd_finished) begin
      $display("ERROR software flip not done within %0d cycles", limit);
      errors++;
    end
  endtask

  task automatic bank_flip(input int bank, input bit [25:0] page, input int tenant);
    bank_want[bank] = 1'b1;
    bank_want_page[bank] = page;
    bank_want_tenant[bank] = tenant;
  endtask

  function automatic bit flips_idle();
    bit idle;
    idle = !flip_running && !cmd_want && !dut.flip_busy && !drain_pending &&
        pending_flips_empty();
    for (int bank = 0; bank < LANES; bank++) begin
      idle &= !bank_want[bank] && !bank_req_valid[bank] && !bank_refused[bank];
    end
    return idle;
  endfunction

  // ---------------------------------------------------------------- traffic
  bit traffic_on;
  int unsigned traffic_percent = 30;
  int unsigned write_percent = 50;
  int unsigned stall_max = 20;
  bit [25:0] traffic_pages[$];

  always @(posedge clk) begin
    if (rst_n && traffic_on && traffic_pages.size() != 0 && $urandom_range(
            99
        ) < traffic_percent) begin
      bit [31:0] line;
      line = {traffic_pages[$urandom_range(traffic_pages.size()-1)], 6'($urandom())};
      void'(create_access(line, $urandom_range(99) < write_percent, $urandom_range(stall_max)));
    end
  end

  // ------------------------------------------------------------ test steps
  // Faults expected, or -1 for at least one
  int expect_faults;
  int expect_flip_faults;
  int expect_drops;
  bit expect_commit = 1'b1;

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit engine_idle();
    return (dut.slot_busy == '0) && (accesses.size() == 0) && (mem_pending.size() == 0) &&
        (demote_frames.size() == 0) && !write_pending && !take_pending && flips_idle();
  endfunction

  function automatic bit queues_empty();
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (cand_queue[tenant].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_idle(input int limit);
    int waited;
    traffic_on = 1'b0;
    waited = 0;
    while (!(engine_idle() && queues_empty()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      $display("ERROR not idle after %0d cycles: %0d accesses, slots %b, queues %0d", limit,
               accesses.size(), dut.slot_busy, !queues_empty());
      errors++;
    end
    wait_cycles(10);
  endtask

  task automatic wait_commit(input bit [25:0] page, input int limit);
    int waited;
    waited = 0;
    while (!commit_cycle.exists(
        page
    ) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!commit_cycle.exists(page)) begin
      $display("ERROR page %h not committed within %0d cycles", page, limit);
      errors++;
    end
  endtask

  function automatic bit [21:0] take_any_free_frame();
    return free_list.pop_front();
  endfunction

  function automatic bit [25:0] fresh_page();
    bit [25:0] page;
    do begin
      page = 26'($urandom_range(26'h3ffff, 26'h100));
    end while (home.exists(
        page
    ));
    return page;
  endfunction

  // First page of a remap table line none of whose pages is in use
  function automatic bit [25:0] fresh_table_line();
    bit [25:0] base;
    bit clash;
    do begin
      base  = fresh_page() & ~26'hf;
      clash = 1'b0;
      for (int index = 0; index < 16; index++) begin
        clash |= home.exists(base + 26'(index));
      end
    end while (clash);
    return base;
  endfunction

  function automatic bit [25:0] ddr_page();
    bit [25:0] page;
    page = fresh_page();
    init_page(page, 1'b0, '0, 0, $urandom_range(1));
    return page;
  endfunction

  function automatic bit [25:0] hbm_page(input int tenant);
    bit [25:0] page;
    bit [21:0] number;
    page = fresh_page();
    number = free_list.pop_front();
    owner_tenant[number] = tenant;
    owner_page[number] = page;
    held[tenant]++;
    init_page(page, 1'b1, number, 4'(tenant), $urandom_range(1));
    return page;
  endfunction

  function automatic bit [21:0] dest_frame_next();
    return free_list[0];
  endfunction

  // Final state: every page holds its data at its home, and the table says so
  task automatic check_final();
    foreach (home[page]) begin
      akm_remap_entry_t entry;
      entry = table_entry(page);
      if (entry.in_hbm != home[page].in_hbm || (entry.in_hbm && entry.frame != home[page].frame)) begin
        $display("ERROR page %h: table entry %h, lanes route to %h", page, entry, home[page]);
        errors++;
      end
      for (int index = 0; index < LINES_PER_PAGE; index++) begin
        bit [31:0] line;
        line = {page, 6'(index)};
        if (peek(home_key(home[page], line)) !== ref_data[line]) begin
          $display("ERROR page %h line %0d: home %h holds stale data", page, index, home_key(
                   home[page], line));
          errors++;
        end
      end
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (promoted_pulses[tenant] != promotions_seen[tenant] ||
          demoted_pulses[tenant] != demotions_seen[tenant]) begin
        $display("ERROR tenant %0d: %0d/%0d promotion pulses/commits, %0d/%0d demotion", tenant,
                 promoted_pulses[tenant], promotions_seen[tenant], demoted_pulses[tenant],
                 demotions_seen[tenant]);
        errors++;
      end
    end
    foreach (popped[key]) begin
      $display("ERROR candidate page %h of tenant %0d was popped and never finished", key[25:0],
               key[29:26]);
      errors++;
    end
    if ((expect_faults >= 0) ? (faults != expect_faults) : (faults + flip_faults == 0)) begin
      $display("ERROR %0d faults, expected %0d", faults, expect_faults);
      errors++;
    end
    if (expect_flip_faults >= 0 && flip_faults != expect_flip_faults) begin
      $display("ERROR %0d FLIP_ERR faults, expected %0d", flip_faults, expect_flip_faults);
      errors++;
    end
    foreach (home[page]) begin
      if (table_bias(page) != home[page].bias_dev) begin
        $display("ERROR page %h: table bias %0d, lanes see %0d", page, table_bias(page),
                 home[page].bias_dev);
        errors++;
      end
    end
    if (!flips_idle()) begin
      $display("ERROR flips left: running %0d, pending %0d", flip_running, !pending_flips_empty());
      errors++;
    end
    if (expect_drops >= 0 && dropped_count != expect_drops) begin
      $display("ERROR %0d dropped candidates counted, expected %0d", dropped_count, expect_drops);
      errors++;
    end
    if (lane_reads_checked == 0 && traffic_pages.size() != 0) begin
      $display("ERROR no lane read was checked");
      errors++;
    end
  endtask

  // ------------------------------------------------------------------ tests
  task automatic test_promote_basic();
    bit [25:0] page;
    page = ddr_page();
    traffic_pages.push_back(page);
    traffic_on = 1'b1;
    write_percent = 30;
    push_candidate(0, page);
    wait_commit(page, 6000);
    wait_idle(20000);
    if (!home[page].in_hbm || promotions_seen[0] != 1) begin
      $display("ERROR page %h was not promoted", page);
      errors++;
    end
    expect_drops = 0;
  endtask

  task automatic test_demote_basic();
    bit [25:0] page;
    bit [21:0] number;
    page   = hbm_page(2);
    number = home[page].frame;
    traffic_pages.push_back(page);
    traffic_on = 1'b1;
    offer_demotion(number, page, 2);
    wait_commit(page, 6000);
    wait_idle(20000);
    if (home[page].in_hbm || demotions_seen[2] != 1 || frees != 1 || owner_tenant.exists(
            number
        )) begin
      $display("ERROR page %h was not demoted with its frame returned (%0d frees)", page, frees);
      errors++;
    end
    expect_drops = 0;
  endtask

  task automatic test_promote_latency();
    bit [25:0] page;
    longint start;
    min_latency = 100;
    max_latency = 100;
    stall_percent = 0;
    take_latency_min = 102;
    take_latency_max = 102;
    table_write_latency_min = 104;
    table_write_latency_max = 104;
    page = ddr_page();
    wait_cycles(5);
    push_candidate(1, page);
    start = cycle;
    wait_commit(page, 6000);
    if (commit_cycle.exists(page)) begin
      $display("promotion latency: %0d cycles from candidate to remap commit",
               commit_cycle[page] - start);
      if (commit_cycle[page] - start > 1500) begin
        $display("ERROR promotion latency above 1,500 cycles");
        errors++;
      end
    end
    wait_idle(20000);
    expect_drops = 0;
  endtask

  task automatic test_copy_under_writes();
    bit [25:0] page[2];
    for (int index = 0; index < 2; index++) begin
      page[index] = ddr_page();
      traffic_pages.push_back(page[index]);
    end
    traffic_percent = 70;
    write_percent = 70;
    stall_max = 4;
    lane_min_latency = 10;
    lane_max_latency = 120;
    traffic_on = 1'b1;
    push_candidate(3, page[0]);
    push_candidate(5, page[1]);
    wait_commit(page[0], 40000);
    wait_commit(page[1], 40000);
    wait_idle(20000);
    $display("answers: %0d to source, %0d to both, %0d waited, %0d reads from the destination",
             answers_source, answers_both, answers_wait, answers_dest);
    if (answers_source == 0 || answers_both == 0 || answers_wait == 0 || answers_dest == 0) begin
      $display("ERROR writes did not meet uncopied, copied and in-flight lines");
      errors++;
    end
    expect_drops = 0;
  endtask

  task automatic test_mig_wb_stall();
    bit [25:0] page;
    bit [31:0] line;
    page = ddr_page();
    traffic_pages.push_back(page);
    line = {page, 6'd0};
    // The write sits in its bank's buffer, not yet translated, when the copy starts
    void'(create_access(line, 1'b1, 900));
    void'(create_access({page, 6'd17}, 1'b1, 600));
    push_candidate(6, page);
    write_percent = 0;
    traffic_on = 1'b1;
    wait_commit(page, 10000);
    wait_idle(20000);
    if (wbb_busy_answers == 0) begin
      $display("ERROR no copy read met a write held in a bank buffer");
      errors++;
    end
    if (commit_cycle.exists(page) && done_data[line] != ref_data[line]) begin
      $display("ERROR stalled write did not complete");
      errors++;
    end
    expect_drops = 0;
  endtask

  task automatic test_mig_abort_drain();
    bit [25:0] page;
    bit [21:0] number;
    int copied;
    page = ddr_page();
    number = dest_frame_next();
    min_latency = 60;
    max_latency = 60;
    push_candidate(7, page);
    // Wait for a few copied lines, then send a write to a copied line whose
    // destination write is slow, then fail the copy of an uncopied line
    copied = 0;
    while (copied < 4) begin
      @(posedge clk);
      copied = 0;
      for (int index = 0; index < LINES_PER_PAGE; index++) begin
        if (hbm_written.exists(hbm_key(number, 6'(index)))) begin
          copied++;
        end
      end
    end
    wait_cycles(4);
    for (int index = 0; index < LINES_PER_PAGE; index++) begin
      if (hbm_written.exists(hbm_key(number, 6'(index))) && index != 63) begin
        slow_dest_latency = 1500;
        void'(create_access({page, 6'(index)}, 1'b1, 0));
        break;
      end
    end
    read_error_key[ddr_key({page, 6'd63})] = 1'b1;
    expect_faults = 1;
    expect_commit = 1'b0;
    wait_cycles(2000);
    read_error_key.delete(ddr_key({page, 6'd63}));
    wait_idle(20000);
    if (home[page].in_hbm || frees != 1 || faults != 1 || answers_both == 0) begin
      $display("ERROR abort: home %h, %0d frees, %0d faults, %0d writes to both", home[page],
               frees, faults, answers_both);
      errors++;
    end
    expect_drops = 0;
  endtask

  task automatic test_copy_error(input bit on_write);
    bit [25:0] page;
    bit [21:0] number;
    key_t key;
    page = ddr_page();
    traffic_pages.push_back(page);
    traffic_on = 1'b1;
    number = dest_frame_next();
    key = on_write ? hbm_key(number, 6'd9) : ddr_key({page, 6'd9});
    if (on_write) begin
      write_error_key[key] = 1'b1;
    end else begin
      read_error_key[key] = 1'b1;
    end
    push_candidate(8, page);
    wait_idle(20000);
    read_error_key.delete(key);
    write_error_key.delete(key);
    if (home[page].in_hbm || faults != 1 || fault_lines[0] != {page, 6'b0} || frees != 1) begin
      $display("ERROR copy error: home %h, %0d faults, %0d frees", home[page], faults, frees);
      errors++;
    end
    // The page promotes once the memory is healthy again
    push_candidate(8, page);
    traffic_on = 1'b1;
    wait_commit(page, 10000);
    wait_idle(20000);
    expect_faults = 1;
    expect_drops  = 0;
  endtask

  task automatic test_tokens();
    bit [25:0] page;
    longint first;
    cfg.cfg.mig_rate[3]  = 16'd64;
    cfg.cfg.mig_depth[3] = 16'd0;
    wait_cycles(4);
    for (int index = 0; index < 4; index++) begin
      page = ddr_page();
      push_candidate(3, page);
    end
    // An unregulated tenant is not held back meanwhile
    page = ddr_page();
    push_candidate(9, page);
    wait_idle(30000);
    if (pop_cycle[3].size() != 4 || pop_cycle[9].size() != 1) begin
      $display("ERROR tokens: %0d and %0d starts", pop_cycle[3].size(), pop_cycle[9].size());
      errors++;
    end else begin
      first = pop_cycle[3][0];
      for (int index = 1; index < 4; index++) begin
        longint gap;
        gap = pop_cycle[3][index] - first;
        // A full bucket of 64 pays the first page; each later one needs
        // 64 tokens at 64 per 256 cycles
        if (gap < longint'(256 * index) - 2 || gap > longint'(256 * index) + 300) begin
          $display("ERROR start %0d of a 64-per-256 tenant came %0d cycles after the first", index,
                   gap);
          errors++;
        end
      end
      $display("tokens: starts at +%0d, +%0d, +%0d cycles", pop_cycle[3][1] - first,
               pop_cycle[3][2] - first, pop_cycle[3][3] - first);
      if (pop_cycle[9][0] - first > 200) begin
        $display("ERROR unregulated tenant waited %0d cycles", pop_cycle[9][0] - first);
        errors++;
      end
    end
    expect_drops = 0;
  endtask

  // Operations in flight per tenant and in total, seen from the ports
  int inflight_max[NUM_TENANTS];
  int promotions_max;
  bit demotion_beside_seven;

  task automatic watch_inflight(output int per_tenant[NUM_TENANTS], output int promotions);
    per_tenant = '{default: 0};
    promotions = 0;
    foreach (popped[key]) begin
      per_tenant[key[29:26]] += popped[key];
      promotions += popped[key];
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (per_tenant[tenant] > inflight_max[tenant]) begin
        inflight_max[tenant] = per_tenant[tenant];
      end
    end
    if (promotions > promotions_max) begin
      promotions_max = promotions;
    end
  endtask

  task automatic test_round_robin_caps();
    bit [25:0] page;
    bit [25:0] victim;
    int first_tenants[$];
    int per_tenant[NUM_TENANTS];
    int promotions;
    int pushed;
    bit other_started_beside_four;
    victim = hbm_page(12);

    // One tenant with a long burst stops at four operations, and another
    // tenant still starts beside it
    take_latency_min = 5;
    take_latency_max = 10;
    min_latency = 250;
    max_latency = 300;
    pushed = 0;
    while (pushed < 10 || !queues_empty()) begin
      @(posedge clk);
      if (pushed < 10 && cand_queue[0].size() < CANDIDATES_PER_TENANT) begin
        page = ddr_page();
        push_candidate(0, page);
        pushed++;
      end
      watch_inflight(per_tenant, promotions);
      if (per_tenant[0] == 4 && cand_queue[1].size() == 0 && pop_cycle[1].size() == 0) begin
        page = ddr_page();
        push_candidate(1, page);
      end
      if (per_tenant[0] == 4 && cand.pop_valid && cand.pop_tenant == 4'd1) begin
        other_started_beside_four = 1'b1;
      end
    end
    wait_idle(60000);
    if (inflight_max[0] != 4 || !other_started_beside_four) begin
      $display("ERROR tenant cap: at most %0d operations of one tenant, other tenant %s",
               inflight_max[0], other_started_beside_four ? "started" : "did not start");
      errors++;
    end

    // Three tenants share the seven promotion slots in turn, and the
    // demotion slot stays free for the CLOCK hand
    take_latency_min = 300;
    take_latency_max = 300;
    min_latency = 150;
    max_latency = 200;
    for (int tenant = 0; tenant < 3; tenant++) begin
      for (int index = 0; index < 4; index++) begin
        page = ddr_page();
        push_candidate(tenant + 4, page);
      end
    end
    while (!queues_empty()) begin
      @(posedge clk);
      watch_inflight(per_tenant, promotions);
      if (promotions == 7 && demote_frames.size() == 0 && demotes_taken == 0) begin
        offer_demotion(home[victim].frame, victim, 12);
      end
      if (promotions == 7 && demotes_taken != 0) begin
        demotion_beside_seven = 1'b1;
      end
      if (first_tenants.size() < 3 && cand.pop_valid) begin
        first_tenants.push_back(int'(cand.pop_tenant));
      end
    end
    wait_idle(60000);
    $display("caps: at most %0d of one tenant alone, %0d, %0d, %0d of three, %0d promotions",
             inflight_max[0], inflight_max[4], inflight_max[5], inflight_max[6], promotions_max);
    if (promotions_max != 7) begin
      $display("ERROR %0d promotions at once, expected a limit of seven", promotions_max);
      errors++;
    end
    if (!demotion_beside_seven || demotions_seen[12] != 1) begin
      $display("ERROR the demotion slot was not free beside seven promotions");
      errors++;
    end
    if (first_tenants.size() != 3 || first_tenants[0] == first_tenants[1] ||
        first_tenants[1] == first_tenants[2] || first_tenants[0] == first_tenants[2]) begin
      $display("ERROR the first three starts were not from three tenants: %p", first_tenants);
      errors++;
    end
    expect_drops = 0;
  endtask

  task automatic test_quota_drop();
    bit [25:0] page[3];
    quota[4] = 1;
    quota_drop_enable = 1'b1;
    for (int index = 0; index < 3; index++) begin
      page[index] = ddr_page();
      push_candidate(4, page[index]);
    end
    wait_idle(30000);
    $display("quota: %0d promoted, %0d dropped, %0d quota drops sent", promotions_seen[4],
             dropped_count, quota_drops_sent);
    if (promotions_seen[4] != 1 || dropped_count != 2 || quota_drops_sent != 2 ||
        drops_reported != 2) begin
      $display("ERROR tenant at quota: expected one promotion and two dropped candidates");
      errors++;
    end
    expect_drops = 2;
  endtask

  task automatic test_demote_while_promote_queued();
    bit [25:0] page;
    bit [21:0] number;
    page   = hbm_page(1);
    number = home[page].frame;
    traffic_pages.push_back(page);
    traffic_on = 1'b1;
    offer_demotion(number, page, 1);
    push_candidate(1, page);
    wait_cycles(3000);
    wait_idle(30000);
    // The candidate meets the demotion in flight and is dropped, or starts
    // after the demotion's commit and promotes the page back
    if (demotions_seen[1] != 1) begin
      $display("ERROR the demotion did not commit");
      errors++;
    end
    if (promotions_seen[1] + dropped_count != 1) begin
      $display("ERROR candidate neither dropped nor promoted once (%0d, %0d)", promotions_seen[1],
               dropped_count);
      errors++;
    end
    // And the other order: the page is queued for promotion while in DDR5,
    // is promoted, and a demotion of its old frame is refused
    expect_drops = -1;
  endtask

  // A write lookup and a candidate head in the first cycle after reset
  task automatic first_cycle_traffic();
    int id;
    int lane;
    bit [31:0] line;
    line = {pages[0], 6'd5};
    id   = create_access(line, 1'b1, 0);
    if (id >= 0) begin
      lane = bank_of(line);
      lane_list[lane] = {};
      lookup_id[lane] = id;
      lookup_cycle[lane] = cycle;
      accesses[id].state = LOOKED_UP;
      lk_valid[lane] = 1'b1;
      lk_page[lane] = pages[0];
      lk_line[lane] = 6'd5;
      lk_write[lane] = 1'b1;
      first_cycle_lookups++;
    end
    push_candidate(2, pages[1]);
    cand.head_valid[2] = 1'b1;
    cand.head_page[2]  = pages[1];
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    wait_cycles($urandom_range(4, 2));
    // Memory outlives the reset; the lanes, banks and queues start empty
    accesses.delete();
    for (int lane = 0; lane < LANES; lane++) begin
      lane_list[lane].delete();
      wdone_queue[lane].delete();
      lookup_id[lane] = -1;
      answer_id[lane] = -1;
    end
    lane_ops.delete();
    line_owner.delete();
    wbb_held.delete();
    frame_inflight.delete();
    colour_count = '{0, 0};
    popped.delete();
    demote_frames.delete();
    demote_pages.delete();
    demote_tenants.delete();
    written.delete();
    written_flip.delete();
    // Control and the banks are reset too
    cmd_want = 1'b0;
    cmd_finished = 1'b1;
    bank_want = '{default: 1'b0};
    bank_refused = '{default: 1'b0};
    // Homes come from the table, and the allocator rebuilds its frames
    free_list.delete();
    owner_tenant.delete();
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      held[tenant] = 0;
    end
    foreach (home[page]) begin
      home[page] = table_entry(page);
      for (int index = 0; index < LINES_PER_PAGE; index++) begin
        bit [31:0] line;
        line = {page, 6'(index)};
        ref_data[line] = peek(home_key(home[page], line));
        done_data[line] = ref_data[line];
      end
      if (home[page].in_hbm) begin
        owner_tenant[home[page].frame] = home[page].tenant;
        owner_page[home[page].frame]   = page;
        held[home[page].tenant]++;
      end
    end
    for (int index = 0; index < FRAMES; index++) begin
      if (!owner_tenant.exists(FIRST_FRAME + 22'(index))) begin
        free_list.push_back(FIRST_FRAME + 22'(index));
      end
    end
    // Reset ends at a falling edge, so that the first cycle out of reset can
    // carry a lookup and a candidate
    @(negedge clk);
    rst_n = 1'b1;
    first_cycle_traffic();
  endtask

  task automatic run_random(input int length, input int candidate_percent);
    longint stop;
    stop = cycle + longint'(length);
    traffic_on = 1'b1;
    while (cycle < stop) begin
      @(posedge clk);
      if ($urandom_range(999) < candidate_percent) begin
        bit [25:0] page;
        int tenant;
        page   = pages[$urandom_range(pages.size()-1)];
        tenant = $urandom_range(NUM_TENANTS - 1);
        if (cand_queue[tenant].size() < CANDIDATES_PER_TENANT) begin
          push_candidate(tenant, page);
        end
      end
      if ($urandom_range(999) < candidate_percent / 2 && demote_frames.size() == 0) begin
        bit [25:0] page;
        page = pages[$urandom_range(pages.size()-1)];
        if (home[page].in_hbm && owner_tenant.exists(home[page].frame)) begin
          offer_demotion(home[page].frame, page, owner_tenant[home[page].frame]);
        end
      end
    end
  endtask

  task automatic test_reset();
    for (int index = 0; index < 12; index++) begin
      void'(ddr_page());
    end
    for (int index = 0; index < 4; index++) begin
      void'(hbm_page(index));
    end
    traffic_pages = pages;
    for (int round = 0; round < 3; round++) begin
      run_random(1500 + $urandom_range(1500), 40);
      traffic_on = 1'b0;
      wait_cycles(300);
      apply_reset();
      run_random(3000, 40);
      wait_idle(40000);
    end
    if (first_cycle_lookups != 3) begin
      $display("ERROR %0d of three resets had a lookup in their first cycle", first_cycle_lookups);
      errors++;
    end
    expect_drops = -1;
  endtask

  task automatic test_random();
    min_latency = 5;
    max_latency = 150;
    stall_percent = 30;
    traffic_percent = 50;
    lane_max_latency = 150;
    free_ready_percent = 40;
    for (int index = 0; index < 24; index++) begin
      void'(ddr_page());
    end
    for (int index = 0; index < 8; index++) begin
      void'(hbm_page($urandom_range(NUM_TENANTS - 1)));
    end
    traffic_pages = pages;
    for (int round = 0; round < 4; round++) begin
      run_random(5000, 60);
      if (round == 1) begin
        read_error_key[ddr_key({pages[$urandom_range(23)], 6'($urandom())})] = 1'b1;
        table_write_fail_once = 1'b1;
        take_fail_once = 1'b1;
      end
      if (round == 2) begin
        read_error_key.delete();
      end
    end
    wait_idle(60000);
    // The failed table write always aborts a commit, so at least one fault
    expect_faults = -1;
    expect_drops  = -1;
    $display("random: %0d commits, %0d drops, %0d faults, %0d lane reads checked", commits,
             dropped_count, faults, lane_reads_checked);
    if (commits < 10) begin
      $display("ERROR only %0d commits in the random run", commits);
      errors++;
    end
  endtask

  // ------------------------------------------------------------ flip tests
  function automatic bit [25:0] biased_page(input bit in_hbm, input int tenant, input bit bias);
    bit [25:0] page;
    bit [21:0] number;
    page   = fresh_page();
    number = '0;
    if (in_hbm) begin
      number = free_list.pop_front();
      owner_tenant[number] = tenant;
      owner_page[number] = page;
      held[tenant]++;
    end
    init_page(page, in_hbm, number, 4'(tenant), bias);
    return page;
  endfunction

  task automatic expect_bias(input bit [25:0] page, input bit bias, input string what);
    if (table_bias(page) != bias || home_of(page).bias_dev != bias) begin
      $display("ERROR %s: page %h has bias %0d in the table, wanted %0d", what, page, table_bias(
               page), bias);
      errors++;
    end
  endtask

  task automatic test_flip_soft();
    bit [25:0] page[2];
    page[0] = biased_page(1'b0, 0, 1'b0);
    page[1] = biased_page(1'b1, 5, 1'b0);
    traffic_pages.delete();
    traffic_pages.push_back(page[0]);
    traffic_pages.push_back(page[1]);
    traffic_on = 1'b1;
    for (int index = 0; index < 2; index++) begin
      soft_flip(page[index], 1'b1, 2);
      wait_soft_flip(3000);
      expect_bias(page[index], 1'b1, "flip to device");
      soft_flip(page[index], 1'b0, 2);
      wait_soft_flip(3000);
      expect_bias(page[index], 1'b0, "flip to host");
    end
    wait_idle(20000);
    if (flips_changed != 4 || drains != 4 || flip_writes != 4 || cmd_failed) begin
      $display("ERROR software flips: %0d changed, %0d drains, %0d table writes", flips_changed,
               drains, flip_writes);
      errors++;
    end
    expect_commit = 1'b0;
  endtask

  task automatic test_flip_unchanged();
    bit [25:0] page[2];
    int reads_before;
    page[0] = biased_page(1'b0, 0, 1'b1);
    page[1] = biased_page(1'b1, 6, 1'b0);
    reads_before = table_reads;
    soft_flip(page[0], 1'b1, 1);
    wait_soft_flip(3000);
    bank_flip(2, page[1], 6);
    wait_idle(20000);
    expect_bias(page[0], 1'b1, "software flip to the bias it had");
    expect_bias(page[1], 1'b0, "bank flip to the bias it had");
    if (flips_unchanged != 2 || flips_ended != 2 || drains != 0 || flip_writes != 0 ||
        table_reads != reads_before + 2) begin
      $display("ERROR unchanged flips: %0d ended, %0d unchanged, %0d drains, %0d writes, %0d reads",
               flips_ended, flips_unchanged, drains, flip_writes, table_reads - reads_before);
      errors++;
    end
    expect_commit = 1'b0;
  endtask

  task automatic test_flip_merge();
    bit [25:0] page[2];
    page[0] = biased_page(1'b0, 0, 1'b1);
    page[1] = biased_page(1'b0, 0, 1'b1);
    drain_min_latency = 300;
    drain_max_latency = 300;
    // Two banks ask for the same page together, a third while its flip is
    // fenced, and a fourth for another page meanwhile, which is kept pending
    bank_flip(0, page[0], 3);
    bank_flip(1, page[0], 4);
    wait_cycles(1);
    while (!fence_was) begin
      @(posedge clk);
    end
    wait_cycles(20);
    bank_flip(2, page[0], 5);
    bank_flip(3, page[1], 6);
    wait_cycles(5);
    if (bank_want[2] || bank_req_valid[2]) begin
      $display("ERROR a bank request for the fenced page was not merged at once");
      errors++;
    end
    if (bank_want[3] || bank_req_valid[3]) begin
      $display("ERROR a request of another tenant for another page was not taken at once");
      errors++;
    end
    // A software flip to the same side merges too, and one to the other side waits
    soft_flip(page[0], 1'b0, 7);
    wait_cycles(5);
    if (cmd_want) begin
      $display("ERROR a software flip to the running flip's side was not merged");
      errors++;
    end
    wait_soft_flip(3000);
    wait_idle(20000);
    expect_bias(page[0], 1'b0, "merged flips");
    expect_bias(page[1], 1'b0, "flip after a merge");
    soft_flip(page[0], 1'b1, 7);
    wait_soft_flip(3000);
    expect_bias(page[0], 1'b1, "flip to device after the merges");
    wait_idle(20000);
    if (flips_started != 3 || merges != 3 || drains != 3) begin
      $display("ERROR merge: %0d flips, %0d merges, %0d drains", flips_started, merges, drains);
      errors++;
    end
    expect_commit = 1'b0;
  endtask

  // A flip and a promotion or demotion of one page each wait for the other
  task automatic test_flip_promote();
    bit [25:0] page[4];
    bit [21:0] number;
    traffic_pages.delete();
    for (int round = 0; round < 3; round++) begin
      page[round] = biased_page(1'b0, 0, 1'b0);
      traffic_pages.push_back(page[round]);
    end
    page[3] = biased_page(1'b1, 9, 1'b0);
    number  = home[page[3]].frame;
    traffic_pages.push_back(page[3]);
    traffic_on = 1'b1;

    push_candidate(4, page[0]);
    soft_flip(page[0], 1'b1, 4);
    wait_soft_flip(6000);
    wait_commit(page[0], 6000);
    wait_idle(20000);

    push_candidate(4, page[1]);
    while (dut.slot_state[0] != akm_mig_pkg::SLOT_COPY) begin
      @(posedge clk);
    end
    soft_flip(page[1], 1'b1, 4);
    wait_soft_flip(6000);
    wait_commit(page[1], 6000);
    if (fence_rise[$] < commit_cycle[page[1]]) begin
      $display("ERROR flip of page %h started before the promotion in flight committed", page[1]);
      errors++;
    end
    wait_idle(20000);

    traffic_on = 1'b1;
    soft_flip(page[2], 1'b1, 4);
    while (!fence_was) begin
      @(posedge clk);
    end
    push_candidate(4, page[2]);
    wait_soft_flip(6000);
    wait_commit(page[2], 6000);
    if (pop_cycle[4][$] <= flip_end_cycle[$]) begin
      $display("ERROR promotion of page %h started while its flip ran", page[2]);
      errors++;
    end
    wait_idle(20000);

    traffic_on = 1'b1;
    offer_demotion(number, page[3], 9);
    soft_flip(page[3], 1'b1, 9);
    wait_soft_flip(6000);
    wait_commit(page[3], 6000);
    wait_idle(20000);

    for (int index = 0; index < 4; index++) begin
      expect_bias(page[index], 1'b1, "flip beside a migration");
      if (home[page[index]].in_hbm != (index < 3)) begin
        $display("ERROR page %h did not end in its new tier", page[index]);
        errors++;
      end
    end
    if (promotions_seen[4] != 3 || demotions_seen[9] != 1 || flips_changed != 4) begin
      $display("ERROR %0d promotions, %0d demotions, %0d flips", promotions_seen[4],
               demotions_seen[9], flips_changed);
      errors++;
    end
    expect_drops = 0;
  endtask

  task automatic test_flip_table_error();
    bit [25:0] page;
    key_t key;
    page = biased_page(1'b0, 0, 1'b0);
    key = table_key(page);
    read_error_key[key] = 1'b1;
    soft_flip(page, 1'b1, 11);
    wait_soft_flip(3000);
    read_error_key.delete(key);
    if (!cmd_failed || flip_faults != 1 || drains != 0) begin
      $display("ERROR table read error: cmd_err %0d, %0d faults, %0d drains", cmd_failed,
               flip_faults, drains);
      errors++;
    end
    expect_bias(page, 1'b0, "flip with a table read error");

    table_write_fail_once = 1'b1;
    soft_flip(page, 1'b1, 11);
    wait_soft_flip(3000);
    if (!cmd_failed || flip_faults != 2 || drains != 1 || redrains != 1) begin
      $display("ERROR table write error: cmd_err %0d, %0d faults, %0d drains, %0d drained back",
               cmd_failed, flip_faults, drains, redrains);
      errors++;
    end
    expect_bias(page, 1'b0, "flip with a table write error");

    // A bank whose flip failed asks again
    bank_flip(1, page, 11);
    wait_idle(20000);
    expect_bias(page, 1'b0, "bank flip after the errors");
    soft_flip(page, 1'b1, 11);
    wait_soft_flip(3000);
    expect_bias(page, 1'b1, "flip once the table is healthy");
    if (cmd_failed) begin
      $display("ERROR a healthy flip reported an error");
      errors++;
    end
    expect_flip_faults = 2;
    expect_commit = 1'b0;
  endtask

  task automatic test_flip_tokens();
    bit [25:0] page[3];
    longint gap;
    cfg.cfg.mig_rate[3]  = 16'd64;
    cfg.cfg.mig_depth[3] = 16'd0;
    wait_cycles(4);
    page[0] = biased_page(1'b0, 0, 1'b1);
    page[1] = biased_page(1'b0, 0, 1'b1);
    page[2] = biased_page(1'b0, 0, 1'b0);
    // The first flip takes the full bucket and ends quickly; the second and
    // a promotion of the same tenant each wait for 64 more tokens
    soft_flip(page[0], 1'b1, 3);
    wait_soft_flip(2000);
    soft_flip(page[1], 1'b1, 3);
    wait_soft_flip(2000);
    push_candidate(3, page[2]);
    wait_commit(page[2], 4000);
    wait_idle(20000);
    if (fence_rise.size() != 2 || pop_cycle[3].size() != 1) begin
      $display("ERROR tokens: %0d flips and %0d promotions started", fence_rise.size(),
               pop_cycle[3].size());
      errors++;
    end else begin
      // A start raises the fence one cycle later
      gap = fence_rise[1] - fence_rise[0];
      $display("flip tokens: second flip %0d cycles after the first, promotion %0d after that",
               gap, pop_cycle[3][0] - (fence_rise[1] - 1));
      if (gap < 254 || gap > 256 + 40) begin
        $display("ERROR second flip of a 64-per-256 tenant started %0d cycles after the first",
                 gap);
        errors++;
      end
      gap = pop_cycle[3][0] - (fence_rise[1] - 1);
      if (gap < 254 || gap > 256 + 40) begin
        $display("ERROR promotion started %0d cycles after the flip that emptied the bucket", gap);
        errors++;
      end
    end
    expect_drops = 0;
  endtask

  task automatic test_flip_reset();
    bit [25:0] page[4];
    for (int index = 0; index < 4; index++) begin
      page[index] = biased_page(index[0], index, 1'b0);
    end
    traffic_pages.delete();
    foreach (page[index]) begin
      traffic_pages.push_back(page[index]);
    end
    for (int round = 0; round < 3; round++) begin
      traffic_on = 1'b1;
      drain_min_latency = 100;
      drain_max_latency = 100;
      table_write_latency_min = 60;
      table_write_latency_max = 60;
      soft_flip(page[round], !table_bias(page[round]), 1);
      // Reset while draining, while the table write is out, or at the end
      while (!(round == 0 ? flip_drain_asked : round == 1 ? write_pending : wake_seen_bank[0])) begin
        @(posedge clk);
      end
      wait_cycles(round == 0 ? 30 : 5);
      traffic_on = 1'b0;
      cmd_want   = 1'b0;
      bank_want  = '{default: 1'b0};
      apply_reset();
      // A bank request in the first cycle out of reset
      bank_want[0] = 1'b1;
      bank_want_page[0] = page[3];
      bank_want_tenant[0] = 2;
      bank_req_valid[0] = 1'b1;
      bank_req_page[0] = page[3];
      bank_req_tenant[0] = 2;
      if (fence_seen[0] !== 1'b0 || wake_seen_bank[0] !== 1'b0) begin
        $display("ERROR fence or wake in the first cycle after reset");
        errors++;
      end
      wait_idle(20000);
      soft_flip(page[round], !table_bias(page[round]), 1);
      wait_soft_flip(3000);
      wait_idle(20000);
    end
    if (flips_ended < 6) begin
      $display("ERROR only %0d flips ended across the resets", flips_ended);
      errors++;
    end
    expect_drops  = -1;
    expect_commit = 1'b0;
  endtask

  task automatic test_flip_random();
    longint stop;
    min_latency = 5;
    max_latency = 150;
    stall_percent = 30;
    traffic_percent = 30;
    drain_min_latency = 10;
    drain_max_latency = 300;
    for (int index = 0; index < 10; index++) begin
      void'(ddr_page());
    end
    for (int index = 0; index < 6; index++) begin
      void'(hbm_page($urandom_range(NUM_TENANTS - 1)));
    end
    traffic_pages = pages;
    traffic_on = 1'b1;
    stop = cycle + 60000;
    while (cycle < stop) begin
      @(posedge clk);
      if ($urandom_range(999) < 10) begin
        int tenant;
        tenant = $urandom_range(NUM_TENANTS - 1);
        if (cand_queue[tenant].size() < CANDIDATES_PER_TENANT) begin
          push_candidate(tenant, pages[$urandom_range(pages.size()-1)]);
        end
      end
      if ($urandom_range(999) < 5 && demote_frames.size() == 0) begin
        bit [25:0] page;
        page = pages[$urandom_range(pages.size()-1)];
        if (home[page].in_hbm && owner_tenant.exists(home[page].frame)) begin
          offer_demotion(home[page].frame, page, owner_tenant[home[page].frame]);
        end
      end
      // Most software flips ask for the other side, so that they change the page
      if ($urandom_range(999) < 25 && !cmd_want && cmd_finished) begin
        bit [25:0] page;
        page = pages[$urandom_range(pages.size()-1)];
        soft_flip(page, ($urandom_range(3) == 0) ? table_bias(page) : !table_bias(page),
                  $urandom_range(NUM_TENANTS - 1));
      end
      if ($urandom_range(999) < 8) begin
        int bank;
        bank = $urandom_range(LANES - 1);
        if (!bank_want[bank] && !bank_req_valid[bank] && !bank_refused[bank]) begin
          bank_flip(bank, pages[$urandom_range(pages.size()-1)], $urandom_range(NUM_TENANTS - 1));
        end
      end
      if (cycle == stop - 40000) begin
        table_write_fail_once = 1'b1;
      end
    end
    wait_idle(60000);
    $display(
        "flip random: %0d flips (%0d changed, %0d unchanged, %0d failed), %0d merges, %0d commits",
        flips_ended, flips_changed, flips_unchanged, flip_faults, merges, commits);
    $display("flip random: %0d cycles from a request to its start on average, %0d at most",
             flip_wait_total / longint'((flips_started != 0) ? flips_started : 1), flip_wait_max);
    if (flips_changed < 20 || flips_unchanged == 0 || merges == 0 || commits < 5) begin
      $display("ERROR too few flips or commits in the random run");
      errors++;
    end
    expect_faults = -1;
    expect_flip_faults = -1;
    expect_drops = -1;
  endtask

  // Fifteen promotions on one remap table line, four tenants, while the
  // sixteenth page of the line flips to device bias and back
  task automatic test_table_line();
    bit [25:0] base;
    bit [25:0] page[16];
    int promoted;
    int reads_before;

    base = fresh_table_line();
    for (int index = 0; index < 16; index++) begin
      page[index] = base + 26'(index);
      init_page(page[index], 1'b0, '0, 4'(index % 4), 1'b0);
    end

    traffic_pages.delete();
    for (int index = 0; index < 16; index++) begin
      traffic_pages.push_back(page[index]);
    end
    traffic_on = 1'b1;
    write_percent = 30;
    reads_before = table_reads;
    for (int index = 0; index < 15; index++) begin
      push_candidate(index % 4, page[index]);
    end

    // The flips start once the first commit is out, so their table reads and
    // writes fall among the commits of the other pages
    while (commits == 0) begin
      @(posedge clk);
    end
    soft_flip(page[15], 1'b1, 3);
    wait_soft_flip(6000);
    expect_bias(page[15], 1'b1, "flip to device on a busy table line");
    soft_flip(page[15], 1'b0, 3);
    wait_soft_flip(6000);
    expect_bias(page[15], 1'b0, "flip to host on a busy table line");

    for (int index = 0; index < 15; index++) begin
      wait_commit(page[index], 20000);
    end
    wait_idle(20000);

    promoted = 0;
    for (int index = 0; index < 15; index++) begin
      promoted += int'(home[page[index]].in_hbm);
    end
    if (promoted != 15 || flips_changed != 2 || flip_writes != 2 || cmd_failed) begin
      $display("ERROR table line: %0d of 15 promoted, %0d flips changed, %0d flip writes",
               promoted, flips_changed, flip_writes);
      errors++;
    end
    $display("table line %h: %0d table reads, %0d commits", base >> 4, table_reads - reads_before,
             commits);
    expect_drops = 0;
  endtask

  // A promotion's commit on a table line that a stream of candidates keeps
  // reading. Every other page of the line is in HBM already, so each of those
  // candidates reads the table line and is dropped, and with one tenant per
  // page five slots keep a table read of the line ready at all times.
  task automatic test_commit_first();
    int unsigned stream_limit;
    int unsigned commit_bound;
    bit [25:0] base;
    bit [25:0] page[16];
    bit stream_on;
    bit asked;
    longint ask_cycle;
    int unsigned reads_before;
    int unsigned reads_at_ask;

    stream_limit = 5000;
    commit_bound = 500;
    min_latency = 100;
    max_latency = 100;
    stall_percent = 0;
    table_write_latency_min = 104;
    table_write_latency_max = 104;
    base = fresh_table_line();
    page[0] = base;
    init_page(page[0], 1'b0, '0, 4'(0), 1'b0);
    for (int index = 1; index < 16; index++) begin
      bit [21:0] number;
      page[index] = base + 26'(index);
      number = free_list.pop_front();
      owner_tenant[number] = index;
      owner_page[number] = page[index];
      held[index]++;
      init_page(page[index], 1'b1, number, 4'(index), 1'b0);
    end

    reads_before = table_reads;
    push_candidate(0, page[0]);
    wait_cycles(2);
    stream_on = 1'b1;
    asked = 1'b0;
    ask_cycle = 0;
    reads_at_ask = 0;
    fork
      while (stream_on) begin
        for (int tenant = 1; tenant < 16; tenant++) begin
          if (cand_queue[tenant].size() == 0) begin
            push_candidate(tenant, page[tenant]);
          end
        end
        @(posedge clk);
      end
      begin
        while (!commit_cycle.exists(
            page[0]
        ) && cycle < ask_cycle + stream_limit) begin
          if (!asked) begin
            for (int index = 0; index < int'(akm_mig_pkg::PROMOTE_SLOTS); index++) begin
              if (dut.slot_state[index] == akm_mig_pkg::SLOT_COMMIT &&
                  dut.slot_page[index] == page[0]) begin
                asked = 1'b1;
                ask_cycle = cycle;
                reads_at_ask = table_reads;
              end
            end
            if (!asked) begin
              ask_cycle = cycle;
            end
          end
          @(posedge clk);
        end
        wait_cycles(300);
        stream_on = 1'b0;
      end
    join

    if (!asked || !commit_cycle.exists(page[0])) begin
      $display("ERROR page %h: commit asked %0d, not committed", page[0], asked);
      errors++;
    end else begin
      $display("commit of page %h after %0d cycles of waiting, %0d table reads before it asked",
               page[0], commit_cycle[page[0]] - ask_cycle, reads_at_ask - reads_before);
      if (commit_cycle[page[0]] - ask_cycle > commit_bound) begin
        $display("ERROR commit took more than %0d cycles under a stream of table reads",
                 commit_bound);
        errors++;
      end
    end
    if (reads_at_ask - reads_before < 4) begin
      $display("ERROR only %0d table reads before the commit asked, no stream",
               reads_at_ask - reads_before);
      errors++;
    end
    wait_idle(20000);
    if (!home[page[0]].in_hbm) begin
      $display("ERROR page %h was not promoted", page[0]);
      errors++;
    end
    expect_drops = int'(pops) - 1;
  endtask

  // A promotion and a flip start on the table line of a commit that waits
  // for the table write of another line. Both read the table line, and both
  // reads must reach memory after the waiting commit's write was sent.
  task automatic test_commit_first_start();
    bit [25:0] base;
    bit [25:0] page[3];
    bit [25:0] other;
    int slot;
    int waited;
    longint asked;
    bit promote_asked;
    bit flip_asked;
    int reads;

    base = fresh_table_line();
    for (int index = 0; index < 3; index++) begin
      page[index] = base + 26'(index);
      init_page(page[index], 1'b0, '0, 4'(index), 1'b0);
    end
    do begin
      other = fresh_page();
    end while ((other >> 4) == (base >> 4));
    init_page(other, 1'b0, '0, 4'(5), 1'b0);

    // The other line's commit keeps the table write busy
    table_write_latency_min = 3000;
    table_write_latency_max = 3000;
    push_candidate(5, other);
    waited = 0;
    while (!(write_pending && write_page_held == other) && waited < 6000) begin
      @(posedge clk);
      waited++;
    end
    table_write_latency_min = 20;
    table_write_latency_max = 60;

    push_candidate(0, page[0]);
    slot   = -1;
    waited = 0;
    while (slot < 0 && write_pending && waited < 6000) begin
      for (int index = 0; index < int'(akm_mig_pkg::OPS); index++) begin
        if (dut.slot_state[index] == akm_mig_pkg::SLOT_COMMIT && dut.slot_page[index] == page[0]) begin
          slot = index;
        end
      end
      @(posedge clk);
      waited++;
    end

    asked = cycle;
    promote_asked = 1'b0;
    flip_asked = 1'b0;
    if (slot < 0) begin
      $display("ERROR commit of page %h did not ask while the table write of page %h was out",
               page[0], other);
      errors++;
    end else begin
      wait_cycles(2);
      push_candidate(1, page[1]);
      soft_flip(page[2], 1'b1, 2);
      while (!commit_cycle.exists(
          page[0]
      ) && cycle < asked + 8000) begin
        if (dut.slot_state[slot] == akm_mig_pkg::SLOT_COMMIT) begin
          for (int index = 0; index < int'(akm_mig_pkg::OPS); index++) begin
            if (dut.table_req[index] && dut.slot_page[index] == page[1]) begin
              promote_asked = 1'b1;
            end
          end
          if (dut.table_req[MIG_FLIP_SLOT] && dut.flip_page == page[2]) begin
            flip_asked = 1'b1;
          end
        end
        @(posedge clk);
      end
    end

    wait_commit(page[0], 8000);
    wait_commit(page[1], 8000);
    wait_soft_flip(8000);
    wait_idle(20000);

    if (!promote_asked || !flip_asked) begin
      $display("ERROR the promotion (%0d) or the flip (%0d) did not ask for its table read",
               promote_asked, flip_asked);
      $display("ERROR while the commit of page %h waited", page[0]);
      errors++;
    end
    reads = 0;
    if (table_read_cycles.exists(table_key(base))) begin
      foreach (table_read_cycles[table_key(
          base
      )][index]) begin
        longint at;
        at = table_read_cycles[table_key(base)][index];
        if (at > asked) begin
          reads++;
          if (!write_sent_cycle.exists(page[0]) || at <= write_sent_cycle[page[0]]) begin
            $display("ERROR %s table read of line %h at cycle %0d ahead of the commit of page %h",
                     table_read_by_flip[table_key(base)][index] ? "flip" : "copy slot", base >> 4,
                     at, page[0]);
            errors++;
          end
        end
      end
    end
    if (reads != 2) begin
      $display("ERROR %0d table reads of line %h after the commit asked, wanted 2", reads,
               base >> 4);
      errors++;
    end
    for (int index = 0; index < 2; index++) begin
      if (!home[page[index]].in_hbm) begin
        $display("ERROR page %h was not promoted", page[index]);
        errors++;
      end
    end
    expect_bias(page[2], 1'b1, "flip on the line of a waiting commit");
    $display("commit of page %h asked at %0d and was sent at %0d, %0d later reads of its line",
             page[0], asked, write_sent_cycle.exists(page[0]) ? write_sent_cycle[page[0]] : -1,
             reads);
    expect_drops = 0;
  endtask

  // ------------------------------------------------- pending flips, nine slots
  // A bank that is free takes the request
  task automatic ask_flip(input bit [25:0] page, input int tenant, output int bank);
    bank = -1;
    while (bank < 0) begin
      for (int index = 0; index < LANES; index++) begin
        if (bank < 0 && !bank_want[index] && !bank_req_valid[index] && !bank_refused[index]) begin
          bank = index;
        end
      end
      if (bank < 0) begin
        @(posedge clk);
      end
    end
    bank_flip(bank, page, tenant);
  endtask

  task automatic wait_fence(input bit [25:0] page, input int limit, output longint at);
    int waited;
    int seen;
    seen = fence_pages.size();
    waited = 0;
    at = -1;
    while (at < 0 && waited < limit) begin
      @(posedge clk);
      waited++;
      for (int index = seen; index < fence_pages.size(); index++) begin
        if (fence_pages[index] == page && at < 0) begin
          at = fence_rise[index];
        end
      end
    end
    if (at < 0) begin
      $display("ERROR no flip of page %h started within %0d cycles", page, limit);
      errors++;
    end
  endtask

  // A tenant at 64 tokens per bucket spends them on an unchanged flip
  task automatic empty_bucket(input int tenant, input bit [15:0] rate);
    bit [25:0] page;
    cfg.cfg.mig_rate[tenant]  = rate;
    cfg.cfg.mig_depth[tenant] = 16'd0;
    wait_cycles(4);
    page = biased_page(1'b0, 0, 1'b0);
    soft_flip(page, 1'b0, tenant);
    wait_soft_flip(3000);
  endtask

  // Promotions and demotions in flight, seen from the ports
  function automatic int demotions_in_flight();
    int count;
    count = int'(demotes_taken);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      count -= int'(demotions_seen[tenant]);
    end
    return count;
  endfunction

  task automatic test_flip_bound();
    bit [25:0] page[20];
    bit [25:0] late;
    longint at;
    int bank;
    int first_fence;
    int ahead;
    // Tenants 1 and 2 hold pending flips without tokens. Tenant 5's flip
    // must start within 10 cycles of its request anyway.
    empty_bucket(1, 16'd1);
    empty_bucket(2, 16'd1);
    for (int index = 0; index < 20; index++) begin
      page[index] = biased_page(1'b0, 0, 1'b1);
    end
    ask_flip(page[0], 1, bank);
    ask_flip(page[1], 2, bank);
    wait_cycles(60);
    if (fence_pages.size() != 2) begin
      $display("ERROR a flip of a tenant without tokens started");
      errors++;
    end
    ask_flip(page[2], 5, bank);
    wait_cycles(1);
    wait_fence(page[2], 400, at);
    $display("flip bound: start %0d cycles after the request, two flips without tokens pending",
             at - 1 - bank_asked_cycle[bank]);
    if (at >= 0 && at - 1 - bank_asked_cycle[bank] > 10) begin
      $display("ERROR flip started %0d cycles after its request, bound 10",
               at - 1 - bank_asked_cycle[bank]);
      errors++;
    end
    wait_idle_flips(3000);
    cfg.cfg.mig_rate[1] = 16'd0;
    cfg.cfg.mig_rate[2] = 16'd0;
    wait_idle(20000);

    // Every other tenant and FLIP_CMD pend while tenant 0's first flip
    // drains, and tenant 0 asks again just behind the round-robin pointer
    drain_min_latency = 300;
    drain_max_latency = 300;
    first_fence = fence_pages.size();
    ask_flip(page[3], 0, bank);
    wait_fence(page[3], 200, at);
    for (int tenant = 1; tenant < NUM_TENANTS; tenant++) begin
      ask_flip(page[3+tenant], tenant, bank);
      wait_cycles(1);
    end
    soft_flip(page[19], 1'b0, 9);
    wait_cycles(8);
    late = biased_page(1'b0, 0, 1'b1);
    ask_flip(late, 0, bank);
    wait_cycles(1);
    wait_fence(late, 40000, at);
    ahead = 0;
    for (int index = first_fence; index < fence_pages.size(); index++) begin
      if (fence_rise[index] > bank_asked_cycle[bank] && fence_pages[index] != late &&
          fence_rise[index] < at) begin
        ahead++;
      end
    end
    $display("flip bound: %0d other flips started ahead of the late request, %0d refused",
             ahead, refusals);
    if (ahead > 16 || refusals != 0) begin
      $display("ERROR %0d flips ahead of one taken request (bound 16), %0d refusals", ahead,
               refusals);
      errors++;
    end
    wait_idle(60000);
    expect_commit = 1'b0;
  endtask

  task automatic wait_idle_flips(input int limit);
    int waited;
    waited = 0;
    while (dut.flip_busy && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // Other tenants keep the flip slot busy while tenant 3 waits for tokens
  bit churn_on;

  task automatic test_flip_tokens_vs_promote();
    bit [25:0] page;
    longint asked;
    longint taken;
    longint at;
    int bank;
    int popped_before;
    int popped_between;
    drain_min_latency = 600;
    drain_max_latency = 600;
    empty_bucket(3, 16'd64);
    churn_on = 1'b1;
    wait_cycles(20);
    // Ask just after another flip started, so that the slot stays busy
    begin
      int seen;
      seen = fence_pages.size();
      while (fence_pages.size() == seen) begin
        @(posedge clk);
      end
    end
    for (int index = 0; index < CANDIDATES_PER_TENANT; index++) begin
      push_candidate(3, ddr_page());
    end
    page = biased_page(1'b0, 0, 1'b1);
    bank_flip(0, page, 3);
    wait_cycles(1);
    asked = bank_asked_cycle[0];
    while (bank_want[0] || bank_req_valid[0]) begin
      @(posedge clk);
    end
    taken = bank_taken_cycle[0];
    if (bank_refused[0] || !flip_pending[3].valid) begin
      $display("ERROR the tenant's flip request was not kept as its pending flip");
      errors++;
    end
    wait_fence(page, 30000, at);
    churn_on = 1'b0;

    // The flip is pending from the cycle after the take, and promotions that
    // start before that only need 64 tokens
    popped_before = 0;
    popped_between = 0;
    foreach (pop_cycle[3][index]) begin
      if (pop_cycle[3][index] >= asked && pop_cycle[3][index] <= taken) begin
        popped_before++;
      end
      if (pop_cycle[3][index] > taken && pop_cycle[3][index] < at) begin
        popped_between++;
      end
    end
    $display("flip tokens vs promote: request taken %0d cycles after it was asked, flip start %0d cycles after the take",
             taken - asked, at - 1 - taken);
    $display("flip tokens vs promote: %0d promotions of its tenant up to the take, %0d while the flip was pending",
             popped_before, popped_between);
    if (popped_between != 0) begin
      $display("ERROR %0d promotions of a tenant with a flip pending took its tokens",
               popped_between);
      errors++;
    end
    wait_idle(60000);
    if (pop_cycle[3].size() != CANDIDATES_PER_TENANT) begin
      $display("ERROR %0d of the tenant's promotions ran after its flip", pop_cycle[3].size());
      errors++;
    end
    expect_drops = -1;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (churn_on) begin
        for (int bank = 1; bank < LANES; bank++) begin
          if (!bank_want[bank] && !bank_req_valid[bank] && !bank_refused[bank] &&
              !flip_pending[7 + bank].valid) begin
            bank_flip(bank, biased_page(1'b0, 0, 1'b1), 7 + bank);
          end
        end
      end
    end
  end

  task automatic test_flip_merge_tenants();
    bit [25:0] blocker;
    bit [25:0] page[2];
    longint at;
    longint pushed;
    int tenants[4];
    int delay[4];
    tenants = '{1, 2, 4, 7};
    foreach (tenants[index]) begin
      cfg.cfg.mig_rate[tenants[index]]  = 16'd4;
      cfg.cfg.mig_depth[tenants[index]] = 16'd0;
    end
    wait_cycles(4);
    drain_min_latency = 500;
    drain_max_latency = 500;
    blocker = biased_page(1'b0, 0, 1'b1);
    page[0] = biased_page(1'b0, 0, 1'b1);
    page[1] = biased_page(1'b0, 0, 1'b1);
    bank_flip(3, blocker, 12);
    wait_cycles(1);
    wait_fence(blocker, 200, at);
    // Tenants 1 and 2 ask for one page, tenant 4 and FLIP_CMD of tenant 7
    // for another, while the slot is busy
    bank_flip(0, page[0], 1);
    wait_cycles(1);
    bank_flip(1, page[0], 2);
    bank_flip(2, page[1], 4);
    wait_cycles(3);
    soft_flip(page[1], 1'b0, 7);
    wait_cycles(6);
    for (int bank = 0; bank < 3; bank++) begin
      if (bank_want[bank] || bank_req_valid[bank] || bank_refused[bank] ||
          bank_taken_cycle[bank] - bank_asked_cycle[bank] > 3) begin
        $display("ERROR bank %0d request not taken within four cycles", bank);
        errors++;
      end
    end
    if (cmd_want) begin
      $display("ERROR FLIP_CMD not taken at once");
      errors++;
    end
    wait_soft_flip(6000);
    wait_idle(20000);
    expect_bias(page[0], 1'b0, "flip asked for by two tenants");
    expect_bias(page[1], 1'b0, "flip asked for by a tenant and FLIP_CMD");
    if (flips_started != 3 || drains != 3 || merges != 2) begin
      $display("ERROR merge across tenants: %0d flips, %0d drains, %0d merges", flips_started,
               drains, merges);
      errors++;
    end

    // Only the tenants whose entries started were charged
    pushed = cycle;
    foreach (tenants[index]) begin
      push_candidate(tenants[index], ddr_page());
    end
    wait_cycles(300);
    foreach (tenants[index]) begin
      delay[index] = (pop_cycle[tenants[index]].size() != 0) ?
          int'(pop_cycle[tenants[index]][0] - pushed) : -1;
    end
    $display("flip merge tenants: promotion waits of tenants 1, 2, 4, 7: %0d %0d %0d %0d",
             delay[0], delay[1], delay[2], delay[3]);
    if (delay[0] >= 0 || delay[2] >= 0 || delay[1] < 0 || delay[1] > 30 || delay[3] < 0 ||
        delay[3] > 30) begin
      $display("ERROR a merged request was charged, or a flip went uncharged");
      errors++;
    end
    foreach (tenants[index]) begin
      cfg.cfg.mig_rate[tenants[index]] = 16'd0;
    end
    wait_idle(20000);
    expect_drops = -1;
  endtask

  // Fill every copy slot, then flip another page
  task automatic fill_copy_slots(input int first_tenant, output bit full);
    bit [25:0] victim;
    int per_tenant[NUM_TENANTS];
    int promotions;
    int waited;
    victim = hbm_page(first_tenant + 2);
    for (int index = 0; index < 4; index++) begin
      push_candidate(first_tenant, ddr_page());
    end
    for (int index = 0; index < 3; index++) begin
      push_candidate(first_tenant + 1, ddr_page());
    end
    offer_demotion(home[victim].frame, victim, first_tenant + 2);
    full = 1'b0;
    waited = 0;
    while (!full && waited < 5000) begin
      @(posedge clk);
      waited++;
      watch_inflight(per_tenant, promotions);
      full = (promotions == 7) && (demotions_in_flight() == 1);
    end
    if (!full) begin
      $display("ERROR seven promotions and a demotion never ran at once");
      errors++;
    end
  endtask

  task automatic test_flip_with_eight_copies();
    bit [25:0] page;
    bit full;
    int per_tenant[NUM_TENANTS];
    int promotions;
    longint at;
    min_latency = 300;
    max_latency = 400;
    take_latency_min = 5;
    take_latency_max = 10;
    page = biased_page(1'b0, 0, 1'b0);
    fill_copy_slots(0, full);
    soft_flip(page, 1'b1, 3);
    wait_fence(page, 400, at);
    watch_inflight(per_tenant, promotions);
    if (promotions != 7 || demotions_in_flight() != 1) begin
      $display("ERROR flip started beside %0d promotions and %0d demotions", promotions,
               demotions_in_flight());
      errors++;
    end
    wait_soft_flip(12000);
    watch_inflight(per_tenant, promotions);
    $display("flip with eight copies: flip ended %0d cycles after its start, with %0d promotions and %0d demotions in flight",
             cycle - at, promotions, demotions_in_flight());
    if (cmd_failed) begin
      $display("ERROR flip beside eight copies failed");
      errors++;
    end
    expect_bias(page, 1'b1, "flip beside eight copies");
    wait_idle(60000);
    expect_drops = 0;
  endtask

  // Seven promotions from four tenants in turn, a demotion and a flip
  task automatic test_round_robin_nine();
    bit [25:0] victim;
    bit [25:0] page;
    int first_tenants[$];
    int per_tenant[NUM_TENANTS];
    int promotions;
    int bank;
    bit flip_beside;
    bit asked;
    longint at;
    min_latency = 250;
    max_latency = 300;
    take_latency_min = 5;
    take_latency_max = 10;
    victim = hbm_page(9);
    page = biased_page(1'b0, 0, 1'b1);
    for (int tenant = 0; tenant < 4; tenant++) begin
      for (int index = 0; index < 4; index++) begin
        push_candidate(tenant, ddr_page());
      end
    end
    flip_beside = 1'b0;
    asked = 1'b0;
    while (!queues_empty()) begin
      @(posedge clk);
      watch_inflight(per_tenant, promotions);
      if (first_tenants.size() < 4 && cand.pop_valid) begin
        first_tenants.push_back(int'(cand.pop_tenant));
      end
      if (promotions == 7 && demote_frames.size() == 0 && demotes_taken == 0) begin
        offer_demotion(home[victim].frame, victim, 9);
      end
      if (promotions == 7 && demotions_in_flight() == 1 && !asked) begin
        bank_flip(0, page, 10);
        asked = 1'b1;
      end
      if (fence_now_page(page) && promotions == 7 && demotions_in_flight() == 1) begin
        flip_beside = 1'b1;
      end
    end
    wait_idle(60000);
    $display("round robin nine: first tenants %p, at most %0d promotions, %0d of one tenant",
             first_tenants, promotions_max, inflight_max[0]);
    if (promotions_max != 7 || !flip_beside || demotions_seen[9] != 1) begin
      $display("ERROR %0d promotions at most, flip beside seven and a demotion %0d, demotions %0d",
               promotions_max, flip_beside, demotions_seen[9]);
      errors++;
    end
    for (int tenant = 0; tenant < 4; tenant++) begin
      if (inflight_max[tenant] > 4) begin
        $display("ERROR tenant %0d ran %0d operations", tenant, inflight_max[tenant]);
        errors++;
      end
    end
    if (first_tenants.size() != 4 || first_tenants[0] == first_tenants[1] ||
        first_tenants[0] == first_tenants[2] || first_tenants[0] == first_tenants[3] ||
        first_tenants[1] == first_tenants[2] || first_tenants[1] == first_tenants[3] ||
        first_tenants[2] == first_tenants[3]) begin
      $display("ERROR the first four starts were not from four tenants: %p", first_tenants);
      errors++;
    end
    expect_bias(page, 1'b0, "flip beside eight copies");
    expect_drops = 0;
  endtask

  function automatic bit fence_now_page(input bit [25:0] page);
    return fence_seen[0] === 1'b1 && fence_page_seen[0] == page;
  endfunction

  // A failed table write drains the page back, even behind a busy probe engine
  task automatic test_flip_write_error_drain();
    bit [25:0] page[2];
    int bank;
    longint held_from;
    page[0] = biased_page(1'b0, 0, 1'b0);
    page[1] = biased_page(1'b1, 6, 1'b1);
    for (int round = 0; round < 2; round++) begin
      int first;
      first = drain_directions.size();
      table_write_fail_once = 1'b1;
      if (round == 0) begin
        soft_flip(page[0], 1'b1, 4);
      end else begin
        ask_flip(page[1], 6, bank);
      end
      // Control holds the second drain off for a while, as behind a flush
      while (!flip_drained) begin
        @(posedge clk);
      end
      drain_ready_percent = 0;
      while (flip_faults == round) begin
        @(posedge clk);
      end
      held_from = cycle;
      while (cycle < held_from + 400) begin
        @(posedge clk);
        if (fence_seen[0] !== 1'b1) begin
          $display("ERROR fence dropped while the second drain waited");
          errors++;
          break;
        end
      end
      drain_ready_percent = 60;
      wait_idle(20000);
      $display("flip write error, round %0d: drains to device so far %p", round,
               drain_directions);
      if (drain_directions.size() != first + 2) begin
        $display("ERROR failed table write of round %0d: %0d drains", round,
                 drain_directions.size() - first);
        errors++;
      end else if (drain_directions[first] != (round == 0) ||
                   drain_directions[first+1] != (round != 0) || !wake_failed_log[$] ||
                   wake_to_device_log[$] != (round == 0)) begin
        $display("ERROR failed table write of round %0d: wake failed %0d to device %0d", round,
                 wake_failed_log[$], wake_to_device_log[$]);
        errors++;
      end
    end
    expect_bias(page[0], 1'b0, "failed flip to device");
    expect_bias(page[1], 1'b1, "failed flip to host");
    if (redrains != 2 || flip_faults != 2) begin
      $display("ERROR %0d second drains and %0d FLIP_ERR for two failed table writes", redrains,
               flip_faults);
      errors++;
    end
    expect_flip_faults = 2;
    expect_commit = 1'b0;
  endtask

  // wake_failed and wake_to_device for every way a flip ends
  task automatic test_flip_wake_bits();
    bit [25:0] page[4];
    key_t key;
    int bank;
    bit want_failed[$];
    bit want_to_device[$];
    page[0] = biased_page(1'b0, 0, 1'b0);
    page[1] = biased_page(1'b0, 0, 1'b1);
    page[2] = biased_page(1'b1, 2, 1'b0);
    page[3] = biased_page(1'b0, 0, 1'b1);
    soft_flip(page[0], 1'b1, 1);
    wait_soft_flip(3000);
    want_failed.push_back(0);
    want_to_device.push_back(1);
    ask_flip(page[1], 2, bank);
    wait_idle(20000);
    want_failed.push_back(0);
    want_to_device.push_back(0);
    soft_flip(page[2], 1'b0, 1);
    wait_soft_flip(3000);
    want_failed.push_back(0);
    want_to_device.push_back(0);
    key = table_key(page[2]);
    read_error_key[key] = 1'b1;
    soft_flip(page[2], 1'b1, 1);
    wait_soft_flip(3000);
    want_failed.push_back(1);
    want_to_device.push_back(1);
    key = table_key(page[3]);
    read_error_key[key] = 1'b1;
    ask_flip(page[3], 3, bank);
    wait_idle(20000);
    want_failed.push_back(1);
    want_to_device.push_back(0);
    read_error_key.delete(table_key(page[2]));
    read_error_key.delete(table_key(page[3]));
    table_write_fail_once = 1'b1;
    ask_flip(page[3], 3, bank);
    wait_idle(20000);
    want_failed.push_back(1);
    want_to_device.push_back(0);
    $display("flip wake bits: failed %p, to device %p", wake_failed_log, wake_to_device_log);
    if (wake_failed_log.size() != want_failed.size()) begin
      $display("ERROR %0d wakes, expected %0d", wake_failed_log.size(), want_failed.size());
      errors++;
    end else begin
      foreach (want_failed[index]) begin
        if (wake_failed_log[index] != want_failed[index] ||
            wake_to_device_log[index] != want_to_device[index]) begin
          $display("ERROR wake %0d: failed %0d to device %0d", index, wake_failed_log[index],
                   wake_to_device_log[index]);
          errors++;
        end
      end
    end
    if (redrains != 1 || wakes_failed != 3) begin
      $display("ERROR wake bits: failed %p to device %p, wanted %p and %p, %0d drained back",
               wake_failed_log, wake_to_device_log, want_failed, want_to_device, redrains);
      errors++;
    end
    expect_flip_faults = 3;
    expect_commit = 1'b0;
  endtask

  // A tenant with a flip pending is refused a second one, and its bank asks
  // again after each wake
  task automatic test_flip_refused();
    bit [25:0] page[3];
    longint at;
    empty_bucket(4, 16'd1);
    for (int index = 0; index < 3; index++) begin
      page[index] = biased_page(1'b0, 0, 1'b1);
    end
    bank_flip(0, page[0], 4);
    wait_cycles(10);
    bank_flip(1, page[1], 4);
    wait_cycles(10);
    if (refusals != 1 || !bank_refused[1]) begin
      $display("ERROR second flip of a tenant with one pending: %0d refusals", refusals);
      errors++;
    end
    // Another tenant's flip wakes the bank, which is refused again
    bank_flip(2, page[2], 9);
    wait_cycles(1);
    wait_fence(page[2], 200, at);
    wait_idle_flips(3000);
    wait_cycles(10);
    if (refusals != 2 || !bank_refused[1]) begin
      $display("ERROR refused bank did not ask again after the wake: %0d refusals", refusals);
      errors++;
    end
    cfg.cfg.mig_rate[4] = 16'd0;
    wait_idle(20000);
    expect_bias(page[0], 1'b0, "pending flip");
    expect_bias(page[1], 1'b0, "flip refused twice");
    $display("flip refused: %0d refusals, %0d flips", refusals, flips_ended);
    if (refusals != 2) begin
      $display("ERROR %0d refusals, expected 2", refusals);
      errors++;
    end
    expect_commit = 1'b0;
  endtask

  // Each flip test runs in a process of its own, because the C++ compiler
  // slows down sharply on one very long coroutine
  int flip_test;
  bit flip_test_done;

  task automatic run_flip_test(input int index);
    flip_test = index;
    wait (flip_test_done);
  endtask

  initial begin
    wait (flip_test == 1);
    test_flip_soft();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 2);
    test_flip_unchanged();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 3);
    test_flip_merge();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 4);
    test_flip_promote();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 5);
    test_flip_table_error();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 6);
    test_flip_tokens();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 7);
    test_flip_reset();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 8);
    test_flip_random();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 9);
    test_table_line();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 10);
    test_commit_first();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 11);
    test_flip_bound();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 12);
    test_flip_tokens_vs_promote();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 13);
    test_flip_merge_tenants();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 14);
    test_flip_with_eight_copies();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 15);
    test_round_robin_nine();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 16);
    test_flip_write_error_drain();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 17);
    test_flip_wake_bits();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 18);
    test_flip_refused();
    flip_test_done = 1'b1;
  end

  initial begin
    wait (flip_test == 19);
    test_commit_first_start();
    flip_test_done = 1'b1;
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    expect_flip_faults = 0;
    cmd_finished = 1'b1;
    flip_wait_total = 0;
    flip_wait_max = 0;
    flip_test = 0;
    flip_test_done = 1'b0;
    errors = 0;
    next_id = 0;
    cycle_limit = 400000;
    expect_faults = 0;
    expect_drops = 0;
    traffic_on = 1'b0;
    void'($value$plusargs("CYCLE_LIMIT=%d", cycle_limit));
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lookup_id[lane] = -1;
      answer_id[lane] = -1;
    end
    colour_count = '{0, 0};
    for (int index = 0; index < FRAMES; index++) begin
      free_list.push_back(FIRST_FRAME + 22'(index));
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      quota[tenant] = FRAMES;
      held[tenant]  = 0;
    end

    cfg.cfg = '0;
    cfg.cfg.traffic_enable = 1'b1;
    cfg.cfg.remap_base = REMAP_BASE;
    cfg.cfg.frame_first = FIRST_FRAME;
    cfg.cfg.frame_count = 23'(FRAMES);
    cfg.cfg.promote_enable = 1'b1;
    cfg.cfg.demote_enable = 1'b1;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "promote_basic": test_promote_basic();
      "demote_basic": test_demote_basic();
      "promote_latency": test_promote_latency();
      "copy_under_writes": test_copy_under_writes();
      "mig_wb_stall": test_mig_wb_stall();
      "mig_abort_drain": test_mig_abort_drain();
      "copy_read_error": test_copy_error(1'b0);
      "copy_write_error": test_copy_error(1'b1);
      "tokens": test_tokens();
      "round_robin_caps": test_round_robin_caps();
      "quota_drop": test_quota_drop();
      "demote_while_promote_queued": test_demote_while_promote_queued();
      "reset": test_reset();
      "random": test_random();
      "flip_soft": run_flip_test(1);
      "flip_unchanged": run_flip_test(2);
      "flip_merge": run_flip_test(3);
      "flip_promote": run_flip_test(4);
      "flip_table_error": run_flip_test(5);
      "flip_tokens": run_flip_test(6);
      "flip_reset": run_flip_test(7);
      "flip_random": run_flip_test(8);
      "table_line": run_flip_test(9);
      "commit_first": run_flip_test(10);
      "flip_bound": run_flip_test(11);
      "flip_tokens_vs_promote": run_flip_test(12);
      "flip_merge_tenants": run_flip_test(13);
      "flip_with_eight_copies": run_flip_test(14);
      "round_robin_nine": run_flip_test(15);
      "flip_write_error_drain": run_flip_test(16);
      "flip_wake_bits": run_flip_test(17);
      "flip_refused": run_flip_test(18);
      "commit_first_start": run_flip_test(19);
      default: begin
        $display("ERROR unknown test %s", test_name);
        errors++;
      end
    endcase

    wait_cycles(20);
    check_final();
    if (commits == 0 && expect_commit) begin
      $display("ERROR no page operation committed");
      errors++;
    end
    if (errors == 0) begin
      $display("%s finished after %0d cycles, %0d commits, %0d copy reads, %0d copy writes",
               test_name, cycle, commits, copy_reads, copy_writes);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
