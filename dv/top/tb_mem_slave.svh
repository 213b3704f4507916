// HBM and DDR5 memory models: sparse line stores behind AXI4 slaves

typedef struct {
  cycle_t at;
  bit is_write;
  longint unsigned line;
  line_mask_t strb;
} tb_mem_failure_t;

class tb_sparse_mem;
  string name;
  line_data_t data[longint unsigned];
  bit read_error[longint unsigned];
  bit write_error[longint unsigned];
  int unsigned busy[longint unsigned];
  int unsigned write_busy[longint unsigned];
  int unsigned reads_of[longint unsigned];
  int unsigned writes_of[longint unsigned];
  cycle_t read_at[longint unsigned];
  cycle_t write_at[longint unsigned];

  // Lines whose every read request and applied write is kept with its cycle
  bit watched[longint unsigned];
  cycle_t watched_reads[longint unsigned][$];
  cycle_t watched_writes[longint unsigned][$];
  cycle_t watched_acks[longint unsigned][$];

  // Source lines of a page operation that may abort: a copy read left in memory by the abort may
  // meet a lane write to the line
  bit write_over_read_ok[longint unsigned];

  // Accesses answered with an error, kept while keep_failures is set
  bit keep_failures;
  tb_mem_failure_t failures[$];

  // Planned errors: the next read or write of a line fails once, and every hit is kept
  bit fail_next_read[longint unsigned];
  bit fail_next_write[longint unsigned];
  tb_mem_failure_t planned_hits[$];

  // Last write of each line answered with OKAY
  cycle_t last_ok_write[longint unsigned];

  function bit take_planned(bit is_write, longint unsigned line, cycle_t now);
    tb_mem_failure_t hit;
    if (is_write ? !fail_next_write.exists(line) : !fail_next_read.exists(line)) return 0;
    if (is_write) fail_next_write.delete(line);
    else fail_next_read.delete(line);
    hit.at = now;
    hit.is_write = is_write;
    hit.line = line;
    hit.strb = '0;
    planned_hits.push_back(hit);
    return 1;
  endfunction

  function void note_failure(bit is_write, longint unsigned line, line_mask_t strb, cycle_t now);
    tb_mem_failure_t failure;
    if (!keep_failures) return;
    failure.at = now;
    failure.is_write = is_write;
    failure.line = line;
    failure.strb = strb;
    failures.push_back(failure);
  endfunction

  // Push through a copy, since the simulator cannot push onto a queue held in an associative array
  function void note_watched(bit is_write, longint unsigned line, cycle_t now);
    cycle_t times[$];
    if (!watched.exists(line)) return;
    if (trace && is_write) $display("mem %s %0d: write of watched line %h", name, now, line);
    if (trace && !is_write) $display("mem %s %0d: read of watched line %h", name, now, line);
    if (is_write) begin
      if (watched_writes.exists(line)) times = watched_writes[line];
      times.push_back(now);
      watched_writes[line] = times;
    end else begin
      if (watched_reads.exists(line)) times = watched_reads[line];
      times.push_back(now);
      watched_reads[line] = times;
    end
  endfunction

  // The cycle a write of a watched line had its B taken
  function void note_acked(longint unsigned line, cycle_t now);
    cycle_t times[$];
    if (!watched.exists(line)) return;
    if (watched_acks.exists(line)) times = watched_acks[line];
    times.push_back(now);
    watched_acks[line] = times;
  endfunction

  function int unsigned count_between(bit is_write, longint unsigned line, cycle_t low,
                                      cycle_t high);
    cycle_t times[$];
    int unsigned count = 0;
    if (is_write && watched_writes.exists(line)) times = watched_writes[line];
    if (!is_write && watched_reads.exists(line)) times = watched_reads[line];
    foreach (times[i]) if (times[i] > low && times[i] < high) count++;
    return count;
  endfunction

  // +TRACE_MEM prints every access to a watched line
  bit trace;

  function new(string name);
    this.name = name;
    trace = $test$plusargs("TRACE_MEM");
  endfunction

  function line_data_t peek(longint unsigned line);
    return data.exists(line) ? data[line] : '0;
  endfunction

  function void poke(longint unsigned line, line_data_t value);
    data[line] = value;
  endfunction

  function void merge(longint unsigned line, line_data_t value, line_mask_t strb);
    line_data_t old = peek(line);
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (strb[b]) old[b*8+:8] = value[b*8+:8];
    end
    data[line] = old;
  endfunction

  function logic [31:0] peek_word(longint unsigned byte_addr);
    line_data_t value = peek(byte_addr >> LINE_OFFSET_W);
    return value[((byte_addr%LINE_BYTES)/4)*32+:32];
  endfunction

  function void poke_word(longint unsigned byte_addr, logic [31:0] word);
    line_data_t value = peek(byte_addr >> LINE_OFFSET_W);
    value[((byte_addr%LINE_BYTES)/4)*32+:32] = word;
    poke(byte_addr >> LINE_OFFSET_W, value);
  endfunction
endclass

// Remap table, frame table and accessed bitmap in the HBM model, and the checks on their writes

localparam int unsigned REMAP_IN_HBM = 22;
localparam int unsigned REMAP_BIAS = 23;
localparam int unsigned FRAME_VALID = 31;
localparam longint unsigned REMAP_TABLE_FRAMES = 65536;
localparam longint unsigned FRAME_TABLE_FRAMES = 4096;

typedef struct {
  cycle_t at;
  longint unsigned page;
  logic [31:0] old_entry;
  logic [31:0] new_entry;
} tb_remap_event_t;

typedef struct {
  cycle_t at;
  longint unsigned frame;
  logic [31:0] old_entry;
  logic [31:0] new_entry;
} tb_frame_event_t;

function automatic logic [31:0] remap_word(int unsigned tenant, bit bias, bit in_hbm,
                                           longint unsigned frame);
  logic [31:0] entry = '0;
  entry[FRAME_W-1:0] = FRAME_W'(frame);
  entry[REMAP_IN_HBM] = in_hbm;
  entry[REMAP_BIAS] = bias;
  entry[27:24] = 4'(tenant);
  return entry;
endfunction

function automatic logic [31:0] frame_word(bit valid, int unsigned tenant, longint unsigned page);
  logic [31:0] entry = '0;
  entry[PAGE_W-1:0] = PAGE_W'(page);
  entry[29:26] = 4'(tenant);
  entry[FRAME_VALID] = valid;
  return entry;
endfunction

class tb_tier_watch;
  tb_sparse_mem hbm;
  longint unsigned remap_base = RESET_REMAP_BASE;
  longint unsigned frame_table_base = RESET_FRAME_TABLE_BASE;
  longint unsigned bitmap_base = RESET_BITMAP_BASE;
  longint unsigned frame_first = RESET_FRAME_FIRST;
  longint unsigned frame_count = RESET_FRAME_COUNT;

  // Quotas as the test last wrote them, checked at every frame table write when known
  int unsigned frame_quota[NUM_TENANTS];
  bit quota_known;

  // Pages in HBM as the remap table says, from the test's own entries and every commit seen
  longint unsigned frame_of_page[longint unsigned];
  longint unsigned page_of_frame[longint unsigned];
  bit valid_frames[longint unsigned];

  // Frames whose page has been demoted but whose entry is not cleared yet; the specification
  // leaves open whether the tenant still holds them, so the quota check leaves them out
  bit released[longint unsigned];

  bit trace;
  tb_bias_model bias;

  tb_remap_event_t remap_events[$];
  tb_frame_event_t frame_events[$];
  int unsigned promotions[NUM_TENANTS];
  int unsigned demotions[NUM_TENANTS];

  // Environment self-check: frame data write number n (counted from 1) lands with a bit flipped
  int unsigned corrupt_frame_write;
  int unsigned frame_writes_seen;

  function new(tb_sparse_mem hbm);
    this.hbm = hbm;
  endfunction

  function line_data_t frame_write_data(longint unsigned line, line_data_t data);
    if (corrupt_frame_write == 0 || !usable(line >> LINE_IN_PAGE_W)) return data;
    frame_writes_seen++;
    if (frame_writes_seen == corrupt_frame_write) begin
      data[0] = ~data[0];
      $display("selfcheck: HBM frame line %h written with bit 0 flipped", line);
    end
    return data;
  endfunction

  function bit in_remap_table(longint unsigned line);
    longint unsigned remap_first = remap_base << LINE_IN_PAGE_W;
    return line >= remap_first && line < remap_first + (REMAP_TABLE_FRAMES << LINE_IN_PAGE_W);
  endfunction

  function bit in_frame_table(longint unsigned line);
    longint unsigned frame_first = frame_table_base << LINE_IN_PAGE_W;
    return line >= frame_first && line < frame_first + (FRAME_TABLE_FRAMES << LINE_IN_PAGE_W);
  endfunction

  function longint unsigned remap_line(longint unsigned page);
    return (remap_base << LINE_IN_PAGE_W) + page / ENTRIES_PER_TABLE_LINE;
  endfunction

  function longint unsigned frame_table_line(longint unsigned frame);
    return (frame_table_base << LINE_IN_PAGE_W) + frame / ENTRIES_PER_TABLE_LINE;
  endfunction

  function longint unsigned bitmap_line(longint unsigned frame);
    return (bitmap_base << LINE_IN_PAGE_W) + frame / (8 * LINE_BYTES);
  endfunction

  function logic [31:0] remap_entry(longint unsigned page);
    return hbm.peek_word((remap_base << PAGE_OFFSET_W) + 4 * page);
  endfunction

  function logic [31:0] frame_entry(longint unsigned frame);
    return hbm.peek_word((frame_table_base << PAGE_OFFSET_W) + 4 * frame);
  endfunction

  function bit accessed(longint unsigned frame);
    line_data_t data = hbm.peek(bitmap_line(frame));
    return data[frame%(8*LINE_BYTES)];
  endfunction

  function bit usable(longint unsigned frame);
    return frame >= frame_first && frame < frame_first + frame_count;
  endfunction

  // Backdoor: the page moves into the frame with its data, as software would place it
  function void place_page(longint unsigned page, longint unsigned frame, int unsigned tenant,
                           bit bias, tb_sparse_mem ddr);
    hbm.poke_word((remap_base << PAGE_OFFSET_W) + 4 * page, remap_word(tenant, bias, 1, frame));
    hbm.poke_word((frame_table_base << PAGE_OFFSET_W) + 4 * frame, frame_word(1, tenant, page));
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      hbm.poke((frame << LINE_IN_PAGE_W) + i, ddr.peek(page * LINES_PER_PAGE + i));
    end
    frame_of_page[page] = frame;
    page_of_frame[frame] = page;
    valid_frames[frame] = 1;
  endfunction

  function int unsigned frames_held(int unsigned tenant);
    int unsigned held = 0;
    foreach (valid_frames[frame]) begin
      logic [31:0] entry = frame_entry(frame);
      if (entry[FRAME_VALID] && entry[29:26] == tenant && !released.exists(frame)) held++;
    end
    return held;
  endfunction

  // Every write the HBM model applies passes here
  function void written(longint unsigned line, line_data_t old_data, line_data_t new_data,
                        line_mask_t strb, cycle_t now);
    longint unsigned remap_first = remap_base << LINE_IN_PAGE_W;
    longint unsigned frame_first_line = frame_table_base << LINE_IN_PAGE_W;
    if (line >= remap_first && line < remap_first + (REMAP_TABLE_FRAMES << LINE_IN_PAGE_W)) begin
      for (int j = 0; j < ENTRIES_PER_TABLE_LINE; j++) begin
        if (strb[4*j+:4] != 0 && old_data[32*j+:32] != new_data[32*j+:32]) begin
          remap_changed((line - remap_first) * ENTRIES_PER_TABLE_LINE + j, old_data[32*j+:32],
                        new_data[32*j+:32], now);
        end
      end
    end
    if (line >= frame_first_line
        && line < frame_first_line + (FRAME_TABLE_FRAMES << LINE_IN_PAGE_W)) begin
      for (int j = 0; j < ENTRIES_PER_TABLE_LINE; j++) begin
        if (strb[4*j+:4] != 0 && old_data[32*j+:32] != new_data[32*j+:32]) begin
          frame_changed((line - frame_first_line) * ENTRIES_PER_TABLE_LINE + j,
                        old_data[32*j+:32], new_data[32*j+:32], now);
        end
      end
    end
  endfunction

  virtual function void remap_changed(longint unsigned page, logic [31:0] old_entry,
                              logic [31:0] new_entry, cycle_t now);
    tb_remap_event_t event_item;
    longint unsigned old_frame = old_entry[FRAME_W-1:0];
    longint unsigned new_frame = new_entry[FRAME_W-1:0];
    string text = $sformatf("remap entry of page %h %h -> %h", page, old_entry, new_entry);
    event_item.at = now;
    event_item.page = page;
    event_item.old_entry = old_entry;
    event_item.new_entry = new_entry;
    remap_events.push_back(event_item);
    if (trace) $display("tiers %0d: %s", now, text);
    tb_log::check(new_entry[31:28] == 0, {text, ": reserved bits set"});
    if (old_entry[REMAP_BIAS] != new_entry[REMAP_BIAS]) begin
      if (bias != null) bias.table_flipped(page, old_entry, new_entry, now, text);
      else tb_log::error({text, ": bias changed"});
    end

    // Demotion, or the old frame given up
    if (old_entry[REMAP_IN_HBM]) begin
      if (page_of_frame.exists(old_frame) && page_of_frame[old_frame] == page) begin
        page_of_frame.delete(old_frame);
      end
      frame_of_page.delete(page);
    end
    if (old_entry[REMAP_IN_HBM] && !new_entry[REMAP_IN_HBM]) begin
      tb_log::check(new_entry[27:24] == 0 && new_frame == 0, {
                    text, ": a demotion leaves tenant or frame set"});
      demotions[old_entry[27:24]]++;
      released[old_frame] = 1;
      tb_log::count("mig_demote_commit");
    end

    // Promotion: the frame table must name the page back, and no other page may hold the frame
    if (new_entry[REMAP_IN_HBM]) begin
      logic [31:0] entry = frame_entry(new_frame);
      tb_log::check(usable(new_frame), {text, ": frame outside the usable frames"});
      tb_log::check(!page_of_frame.exists(new_frame), $sformatf(
                    "%s: frame %h already held by page %h", text, new_frame,
                    page_of_frame.exists(new_frame) ? page_of_frame[new_frame] : 0));
      tb_log::check(entry[FRAME_VALID] && entry[PAGE_W-1:0] == page
                    && entry[29:26] == new_entry[27:24], $sformatf(
                    "%s: frame table entry of frame %h is %h", text, new_frame, entry));
      if (!old_entry[REMAP_IN_HBM]) begin
        promotions[new_entry[27:24]]++;
        tb_log::count("mig_promote_commit");
      end
      page_of_frame[new_frame] = page;
      frame_of_page[page] = new_frame;
    end
    check_agreement(text);
  endfunction

  virtual function void frame_changed(longint unsigned frame, logic [31:0] old_entry,
                              logic [31:0] new_entry, cycle_t now);
    tb_frame_event_t event_item;
    string text = $sformatf("frame table entry of frame %h %h -> %h", frame, old_entry, new_entry);
    event_item.at = now;
    event_item.frame = frame;
    event_item.old_entry = old_entry;
    event_item.new_entry = new_entry;
    frame_events.push_back(event_item);
    if (trace) $display("tiers %0d: %s", now, text);
    tb_log::check(usable(frame), {text, ": frame outside the usable frames"});
    if (page_of_frame.exists(frame)) begin
      tb_log::check(new_entry[FRAME_VALID] && new_entry[PAGE_W-1:0] == page_of_frame[frame],
                    $sformatf("%s: page %h still lives in the frame", text, page_of_frame[frame]));
    end
    if (new_entry[FRAME_VALID]) begin
      longint unsigned page = new_entry[PAGE_W-1:0];
      tb_log::check(!frame_of_page.exists(page) || frame_of_page[page] == frame, $sformatf(
                    "%s: page %h lives in frame %h", text, page,
                    frame_of_page.exists(page) ? frame_of_page[page] : 0));
      valid_frames[frame] = 1;
      if (!page_of_frame.exists(frame)) released.delete(frame);
      if (quota_known) begin
        int unsigned tenant = new_entry[29:26];
        tb_log::check(frames_held(tenant) <= frame_quota[tenant], $sformatf(
                      "%s: tenant %0d holds %0d frames, quota %0d", text, tenant,
                      frames_held(tenant), frame_quota[tenant]));
      end
    end else begin
      valid_frames.delete(frame);
      released.delete(frame);
    end
  endfunction

  // Every page in HBM names a valid frame table entry that names the page back
  function void check_agreement(string text);
    foreach (frame_of_page[page]) begin
      logic [31:0] entry = frame_entry(frame_of_page[page]);
      tb_log::check(entry[FRAME_VALID] && entry[PAGE_W-1:0] == page, $sformatf(
                    "after %s: page %h in frame %h, whose entry is %h", text, page,
                    frame_of_page[page], entry));
    end
  endfunction

  // At rest: the tables agree both ways, and no valid frame entry is left without its page
  function void check_at_rest(string when);
    check_agreement(when);
    foreach (valid_frames[frame]) begin
      logic [31:0] entry = frame_entry(frame);
      logic [31:0] back;
      if (!entry[FRAME_VALID]) continue;
      back = remap_entry(entry[PAGE_W-1:0]);
      tb_log::check(back[REMAP_IN_HBM] && back[FRAME_W-1:0] == frame, $sformatf(
                    "%s: frame %h names page %h, whose remap entry is %h", when, frame,
                    entry[PAGE_W-1:0], back));
    end
  endfunction

  // First remap change of the page at or after a cycle, or null time NEVER
  function cycle_t remap_change_at(longint unsigned page, cycle_t since, output logic [31:0] entry);
    foreach (remap_events[i]) begin
      if (remap_events[i].page == page && remap_events[i].at >= since) begin
        entry = remap_events[i].new_entry;
        return remap_events[i].at;
      end
    end
    entry = '0;
    return NEVER;
  endfunction

  // First frame table write that clears the frame's entry at or after a cycle
  function cycle_t frame_free_at(longint unsigned frame, cycle_t since);
    foreach (frame_events[i]) begin
      if (frame_events[i].at >= since && frame_events[i].frame == frame
          && !frame_events[i].new_entry[FRAME_VALID]) begin
        return frame_events[i].at;
      end
    end
    return NEVER;
  endfunction

  // First frame table write naming the page as valid at or after a cycle
  function cycle_t frame_take_at(longint unsigned page, cycle_t since,
                                 output longint unsigned frame);
    foreach (frame_events[i]) begin
      if (frame_events[i].at >= since && frame_events[i].new_entry[FRAME_VALID]
          && frame_events[i].new_entry[PAGE_W-1:0] == page) begin
        frame = frame_events[i].frame;
        return frame_events[i].at;
      end
    end
    frame = 0;
    return NEVER;
  endfunction
endclass

class tb_mem_access;
  logic [MEM_ID_W-1:0] id;
  longint unsigned line;
  line_data_t data;
  line_mask_t strb;
  cycle_t due;
  bit has_data;
  bit planned_fail;
  logic [1:0] resp;
endclass

class tb_mem_slave;
  virtual tb_axi_if vif;
  tb_sparse_mem mem;
  string name;
  int index;
  bit is_hbm;

  // Knobs
  int unsigned latency_min = 4;
  int unsigned latency_max = 40;
  int unsigned ready_percent = 75;
  bit fixed_latency;

  // Every B this many cycles after its data when not zero, as a slow write path would answer
  int unsigned write_latency;

  // Holds AW and W low, as a busy controller would
  bit hold_writes;
  cycle_t held_aw_since[longint unsigned];

  tb_tier_watch watch;

  tb_mem_access write_wait[$];
  tb_mem_access early_data[$];
  tb_mem_access read_list[$];
  tb_mem_access write_list[$];
  tb_mem_access read_head;
  tb_mem_access write_head;
  bit read_ids[int];
  bit write_ids[int];
  int unsigned reads;
  int unsigned writes;
  int unsigned cycles_out_of_reset;

  function new(virtual tb_axi_if vif, tb_sparse_mem mem, string name, int index, bit is_hbm);
    this.vif = vif;
    this.mem = mem;
    this.name = name;
    this.index = index;
    this.is_hbm = is_hbm;
    drive_idle();
  endfunction

  function void drive_idle();
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.arready <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
    vif.rvalid <= 1'b0;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= 1'b0;
  endfunction

  // In-flight accesses are lost with a reset; memory contents stay
  function void reset();
    foreach (write_wait[i]) release_line(write_wait[i].line, 1);
    foreach (read_list[i]) release_line(read_list[i].line, 0);
    foreach (write_list[i]) release_line(write_list[i].line, 1);
    if (read_head != null) release_line(read_head.line, 0);
    if (write_head != null) release_line(write_head.line, 1);
    write_wait.delete();
    early_data.delete();
    read_list.delete();
    write_list.delete();
    read_head  = null;
    write_head = null;
    read_ids.delete();
    write_ids.delete();
    cycles_out_of_reset = 0;
  endfunction

  function void release_line(longint unsigned line, bit is_write);
    if (mem.busy.exists(line) && mem.busy[line] > 0) mem.busy[line]--;
    if (is_write && mem.write_busy.exists(line) && mem.write_busy[line] > 0) mem.write_busy[line]--;
  endfunction

  function cycle_t due_time(cycle_t now);
    if (fixed_latency) return now + 100;
    if (chance(5)) return now + latency_max + pick(4 * latency_max);
    return now + latency_min + pick(latency_max - latency_min + 1);
  endfunction

  function bit check_request(string kind, logic [AXI_ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len,
                             logic [2:0] size, logic [1:0] burst);
    longint unsigned line = addr[MEM_ADDR_W-1:LINE_OFFSET_W];
    bit ok = 1;
    tb_log::checks++;
    if (len != 0 || size != 3'd6 || burst != AXI_BURST_INCR || addr[LINE_OFFSET_W-1:0] != 0) begin
      tb_log::error($sformatf(
                    "%s %s: not a single aligned line (addr %h len %0d size %0d burst %0d)",
                    name,
                    kind,
                    addr,
                    len,
                    size,
                    burst
                    ));
      ok = 0;
    end
    if (is_hbm) begin
      if (addr[MEM_ADDR_W-1:HBM_ADDR_W] != 0) begin
        tb_log::error($sformatf("%s %s: address %h beyond HBM", name, kind, addr));
        ok = 0;
      end else if (hbm_port_of(line[FRAME_W+LINE_IN_PAGE_W-1:0]) != index) begin
        tb_log::error($sformatf("%s %s: HBM line %h belongs to another port", name, kind, line));
        ok = 0;
      end
    end else if (ddr_port_of(line[LINE_ADDR_W-1:0]) != index) begin
      tb_log::error($sformatf("%s %s: DDR line %h belongs to another port", name, kind, line));
      ok = 0;
    end

    // Two reads of one line may overlap, since they leave no order to the memory and the
    // ports do not show which unit made each; a write may not meet any other access
    if (kind == "write" && mem.write_over_read_ok.exists(line) && mem.busy.exists(line)
        && mem.busy[line] > 0 && !(mem.write_busy.exists(line) && mem.write_busy[line] > 0)) begin
      tb_log::count("mem_write_over_aborted_copy_read");
    end else if (kind == "write" ? mem.busy.exists(line) && mem.busy[line] > 0 :
        mem.write_busy.exists(line) && mem.write_busy[line] > 0) begin
      tb_log::error($sformatf(
                    "%s %s: access to memory line %h while a %s is in flight", name, kind, line,
                    kind == "write" ? "read or write" : "write"));
      ok = 0;
    end else if (mem.busy.exists(line) && mem.busy[line] > 0) begin
      tb_log::count("mem_read_overlap");
    end
    return ok;
  endfunction

  function void tick(cycle_t now, bit rst_n);
    if (!rst_n) begin
      reset();
      drive_idle();
      return;
    end
    cycles_out_of_reset++;

    // Requests
    if (vif.arvalid && vif.arready) begin
      tb_mem_access access = new();
      void'(check_request("read", vif.araddr, vif.arlen, vif.arsize, vif.arburst));
      access.id   = vif.arid;
      access.line = vif.araddr[MEM_ADDR_W-1:LINE_OFFSET_W];
      access.due  = due_time(now);
      access.planned_fail = mem.take_planned(0, access.line, now);
      if (read_ids.exists(access.id)) begin
        tb_log::error($sformatf("%s: read ID %0d reused while outstanding", name, access.id));
      end
      read_ids[access.id] = 1;
      mem.busy[access.line] = mem.busy.exists(access.line) ? mem.busy[access.line] + 1 : 1;
      mem.reads_of[access.line] = mem.reads_of.exists(access.line) ? mem.reads_of[access.line] + 1 :
          1;
      mem.read_at[access.line] = now;
      mem.note_watched(0, access.line, now);
      read_list.push_back(access);
      reads++;
    end
    if (vif.awvalid && vif.awready) begin
      tb_mem_access access = new();
      void'(check_request("write", vif.awaddr, vif.awlen, vif.awsize, vif.awburst));
      access.id   = vif.awid;
      access.line = vif.awaddr[MEM_ADDR_W-1:LINE_OFFSET_W];
      if (write_ids.exists(access.id)) begin
        tb_log::error($sformatf("%s: write ID %0d reused while outstanding", name, access.id));
      end
      write_ids[access.id]  = 1;
      mem.busy[access.line] = mem.busy.exists(access.line) ? mem.busy[access.line] + 1 : 1;
      mem.write_busy[access.line] = mem.write_busy.exists(access.line) ?
          mem.write_busy[access.line] + 1 : 1;
      write_wait.push_back(access);
      if (early_data.size() > 0) begin
        tb_mem_access early = early_data.pop_front();
        write_data(access, early.data, early.strb, now);
      end
    end
    if (vif.wvalid && vif.wready) begin
      tb_mem_access access = null;
      foreach (write_wait[i]) begin
        if (!write_wait[i].has_data) begin
          access = write_wait[i];
          break;
        end
      end
      if (!vif.wlast) tb_log::error($sformatf("%s: WLAST low on a single-beat write", name));
      if (access == null) begin
        // A beat may lead its AW, and beats come in AW order, so it belongs to the next AW
        tb_mem_access early = new();
        tb_log::count("mem_w_before_aw");
        early.has_data = 1;
        early.data = vif.wdata;
        early.strb = vif.wstrb;
        early_data.push_back(early);
      end else begin
        write_data(access, vif.wdata, vif.wstrb, now);
      end
    end
    while (write_wait.size() > 0 && write_wait[0].has_data) begin
      write_list.push_back(write_wait.pop_front());
    end

    // Responses taken
    if (vif.rvalid && vif.rready && read_head != null) begin
      release_line(read_head.line, 0);
      read_ids.delete(read_head.id);
      read_head = null;
    end
    if (vif.bvalid && vif.bready && write_head != null) begin
      mem.note_acked(write_head.line, now);
      release_line(write_head.line, 1);
      write_ids.delete(write_head.id);
      write_head = null;
    end
    if (cycles_out_of_reset > 2 && (!vif.rready || !vif.bready)) begin
      tb_log::error($sformatf("%s: RREADY or BREADY low out of reset", name));
    end

    // Next responses, in any order unless the latency is fixed
    if (read_head == null) read_head = take_due(read_list, now);
    if (write_head == null) write_head = take_due(write_list, now);
    if (read_head != null) begin
      vif.rvalid <= 1'b1;
      vif.rid <= read_head.id;
      vif.rlast <= 1'b1;
      if (mem.read_error.exists(read_head.line) || read_head.planned_fail) begin
        mem.note_failure(0, read_head.line, '0, now);
        vif.rresp <= AXI_RESP_SLVERR;
        vif.rdata <= random_line();
      end else begin
        vif.rresp <= AXI_RESP_OKAY;
        vif.rdata <= mem.peek(read_head.line);
      end
    end else begin
      vif.rvalid <= 1'b0;
    end
    if (write_head != null) begin
      vif.bvalid <= 1'b1;
      vif.bid <= write_head.id;
      vif.bresp <= write_head.resp;
    end else begin
      vif.bvalid <= 1'b0;
    end

    // Request backpressure
    if (vif.awvalid && !vif.awready && hold_writes) begin
      longint unsigned line = vif.awaddr[MEM_ADDR_W-1:LINE_OFFSET_W];
      if (!held_aw_since.exists(line)) held_aw_since[line] = now;
    end
    vif.arready <= fixed_latency || chance(ready_percent);
    vif.awready <= !hold_writes && (fixed_latency || chance(ready_percent));
    vif.wready  <= !hold_writes && (fixed_latency || chance(ready_percent));
  endfunction

  function void write_data(tb_mem_access access, line_data_t data, line_mask_t strb, cycle_t now);
    access.has_data = 1;
    tb_log::check(strb == '1 || is_hbm && watch != null
                  && (watch.in_remap_table(access.line) || watch.in_frame_table(access.line)),
                  $sformatf("%s: write of line %h with strobe %h outside the entry tables", name,
                            access.line, strb));
    if (mem.write_error.exists(access.line) || mem.take_planned(1, access.line, now)) begin
      mem.note_failure(1, access.line, strb, now);
      access.resp = AXI_RESP_SLVERR;
    end else begin
      line_data_t old_data = mem.peek(access.line);
      if (watch != null && is_hbm) data = watch.frame_write_data(access.line, data);
      mem.merge(access.line, data, strb);
      mem.last_ok_write[access.line] = now;
      access.resp = AXI_RESP_OKAY;
      if (watch != null) watch.written(access.line, old_data, mem.peek(access.line), strb, now);
    end
    mem.write_at[access.line] = now;
    mem.note_watched(1, access.line, now);
    mem.writes_of[access.line] = mem.writes_of.exists(access.line) ?
        mem.writes_of[access.line] + 1 : 1;
    access.due = write_latency != 0 ? now + write_latency : due_time(now);
    writes++;
  endfunction

  function tb_mem_access take_due(ref tb_mem_access list[$], input cycle_t now);
    int due[$];
    int chosen;
    tb_mem_access access;
    foreach (list[i]) if (list[i].due <= now) due.push_back(i);
    if (due.size() == 0) return null;
    chosen = fixed_latency ? due[0] : due[pick(due.size())];
    access = list[chosen];
    list.delete(chosen);
    return access;
  endfunction

  function bit idle();
    return write_wait.size() == 0 && early_data.size() == 0 && read_list.size() == 0 && write_list.size() == 0
        && read_head == null && write_head == null;
  endfunction
endclass
