// Tiering with every feature on at once: tenants, regulators, memory errors, resets and flips

localparam int unsigned ALL_PAGE_SPACING = 256;
localparam int unsigned ALL_LINES_PER_PAGE = 24;
localparam int unsigned ALL_SERVICE_CYCLES = 100;
localparam cycle_t ALL_FAULT_LOOKBACK = 5000;

localparam int unsigned ALL_FLIP_START = 0;
localparam int unsigned ALL_FLIP_TO_DEVICE = 1;
localparam int unsigned ALL_FLIP_BUSY = 0;
localparam int unsigned ALL_FLIP_DONE = 1;
localparam int unsigned ALL_FLIP_ERROR = 2;

localparam logic [APB_ADDR_W-1:0] ALL_TREG_MSHR_MIN = 16'h04;
localparam logic [APB_ADDR_W-1:0] ALL_TREG_MSHR_MAX = 16'h08;
localparam logic [APB_ADDR_W-1:0] ALL_TREG_INGRESS_RATE = 16'h30;
localparam logic [APB_ADDR_W-1:0] ALL_TREG_INGRESS_DEPTH = 16'h34;

typedef struct {
  cycle_t at;
  akm_fault_e kind;
  int unsigned source;
  int unsigned tenant;
  line_t line;
} tb_timed_fault_t;

// One injected error: lines of one memory that fail their reads or writes until a cycle
class tb_error_window;
  string kind;
  tb_sparse_mem mem;
  bit on_write;
  longint unsigned lines[$];
  cycle_t close_at;

  function void apply();
    foreach (lines[i]) begin
      if (on_write) mem.write_error[lines[i]] = 1;
      else mem.read_error[lines[i]] = 1;
    end
  endfunction

  function void remove();
    foreach (lines[i]) begin
      if (on_write) mem.write_error.delete(lines[i]);
      else mem.read_error.delete(lines[i]);
    end
  endfunction
endclass

// The HBM tables checked again from memory at every table write, plus routing of page copies
class tb_all_watch extends tb_tier_watch;
  tb_ctx ctx;
  tb_sparse_mem ddr;

  // Working set of the test
  bit pages[longint unsigned];

  // Promotions seen from their frame table write until their commit or the frame's release
  longint unsigned copy_frame[longint unsigned];
  cycle_t copy_start[longint unsigned];

  // Last remap change of each page
  cycle_t changed_at[longint unsigned];

  // Every page a frame has held, keyed by frame and page together
  bit held_by[longint unsigned];

  // A frame taken while this is set fails every data write until the frame is released
  bit arm_copy_write;
  bit failing_frames[longint unsigned];

  // Failed frame table writes already looked at
  int unsigned failures_seen;

  // Flips seen in the table
  int unsigned flips_to_device;
  int unsigned flips_to_host;

  function new(tb_sparse_mem hbm, tb_sparse_mem ddr, tb_ctx ctx);
    super.new(hbm);
    this.ddr = ddr;
    this.ctx = ctx;
  endfunction

  function longint unsigned frame_line(longint unsigned frame, int unsigned index);
    return (frame << LINE_IN_PAGE_W) + index;
  endfunction

  function bit frame_held_by(longint unsigned frame, longint unsigned page);
    return held_by.exists((frame << PAGE_W) | page);
  endfunction

  // A frame whose entry write failed is out of use until the next rebuild, and no tenant holds it
  function void note_lost_frames();
    while (failures_seen < hbm.failures.size()) begin
      tb_mem_failure_t failure = hbm.failures[failures_seen];
      failures_seen++;
      if (!failure.is_write || !in_frame_table(failure.line)) continue;
      for (int j = 0; j < ENTRIES_PER_TABLE_LINE; j++) begin
        longint unsigned frame = (failure.line - (frame_table_base << LINE_IN_PAGE_W))
            * ENTRIES_PER_TABLE_LINE + j;
        if (failure.strb[4*j+:4] != 0 && usable(frame) && !page_of_frame.exists(frame)) begin
          released[frame] = 1;
          tb_log::count("all_frame_lost");
        end
      end
    end
  endfunction

  virtual function void remap_changed(longint unsigned page, logic [31:0] old_entry,
                                      logic [31:0] new_entry, cycle_t now);
    string text = $sformatf("remap entry of page %h %h -> %h", page, old_entry, new_entry);
    note_lost_frames();
    super.remap_changed(page, old_entry, new_entry, now);

    // Bias flips: the host holds nothing of a page that turns device-biased
    if (old_entry[REMAP_BIAS] != new_entry[REMAP_BIAS]) begin
      tb_log::check(
          old_entry[REMAP_IN_HBM] == new_entry[REMAP_IN_HBM]
                    && old_entry[FRAME_W-1:0] == new_entry[FRAME_W-1:0]
                    && old_entry[27:24] == new_entry[27:24],
          {text, ": a flip changed more than the bias"});
      if (new_entry[REMAP_BIAS]) begin
        for (int i = 0; i < LINES_PER_PAGE; i++) begin
          line_t line = line_t'(page * LINES_PER_PAGE + i);
          tb_log::check(
              ctx.host.state_of(line) == HOST_I, $sformatf(
              "%s: host still holds line %h in state %s", text, line, ctx.host.state_of(line).name()
              ));
        end
        flips_to_device++;
        tb_log::count("all_flip_to_device");
      end else begin
        flips_to_host++;
        tb_log::count("all_flip_to_host");
      end
    end

    // Promotion commit: every line copied in between, and the routing the ports show
    if (!old_entry[REMAP_IN_HBM] && new_entry[REMAP_IN_HBM]) begin
      longint unsigned frame = new_entry[FRAME_W-1:0];
      if (failing_frames.exists(frame)) begin
        tb_log::error($sformatf(
                      "%s: committed although every copy write to frame %h failed", text, frame));
      end
      if (hbm.watched_reads.exists(remap_line(page))) begin
        cycle_t walks[$] = hbm.watched_reads[remap_line(page)];
        foreach (walks[i]) begin
          if (walks[i] + 150 >= now && walks[i] <= now) tb_log::count("all_walk_near_commit");
        end
      end
      if (copy_start.exists(page) && copy_frame[page] == frame) begin
        promotion_routes(page, frame, copy_start[page], now);
      end else begin
        tb_log::error($sformatf("%s: commit without a frame table write for the page", text));
      end
    end
    if (old_entry[REMAP_IN_HBM] && !new_entry[REMAP_IN_HBM] && changed_at.exists(page)) begin
      demotion_routes(page, old_entry[FRAME_W-1:0], changed_at[page], now);
    end
    copy_start.delete(page);
    copy_frame.delete(page);
    changed_at[page] = now;
    scan_tables(text);
  endfunction

  virtual function void frame_changed(longint unsigned frame, logic [31:0] old_entry,
                                      logic [31:0] new_entry, cycle_t now);
    string text = $sformatf("frame table entry of frame %h %h -> %h", frame, old_entry, new_entry);
    note_lost_frames();
    super.frame_changed(frame, old_entry, new_entry, now);
    if (new_entry[FRAME_VALID]) begin
      longint unsigned page = new_entry[PAGE_W-1:0];
      logic [31:0] remap = remap_entry(page);
      held_by[(frame<<PAGE_W)|page] = 1;
      if (hbm.read_error.exists(frame_line(frame, 0))) ctx.fail_pages[page] = 1;
      if (quota_known && frames_held(new_entry[29:26]) == frame_quota[new_entry[29:26]]) begin
        tb_log::count("all_quota_reached");
      end
      if (!remap[REMAP_IN_HBM]) begin
        copy_start[page] = now;
        copy_frame[page] = frame;
        if (arm_copy_write) begin
          arm_copy_write = 0;
          failing_frames[frame] = 1;
          for (int i = 0; i < LINES_PER_PAGE; i++)
          ddr.write_over_read_ok[page*LINES_PER_PAGE+i] = 1;
          $display("tier_all %0d: copy writes to frame %h of page %h fail", now, frame, page);
          for (int i = 0; i < LINES_PER_PAGE; i++) hbm.write_error[frame_line(frame, i)] = 1;
        end
      end
    end else begin
      // A released frame takes no more copy writes, so its injected errors end here
      if (failing_frames.exists(frame)) begin
        for (int i = 0; i < LINES_PER_PAGE; i++) hbm.write_error.delete(frame_line(frame, i));
        failing_frames.delete(frame);
      end
      foreach (copy_frame[page]) begin
        if (copy_frame[page] == frame) begin
          copy_frame.delete(page);
          copy_start.delete(page);
          break;
        end
      end
    end
    scan_tables(text);
  endfunction

  function void clear_failing_frames();
    foreach (failing_frames[frame]) begin
      for (int i = 0; i < LINES_PER_PAGE; i++) hbm.write_error.delete(frame_line(frame, i));
    end
    failing_frames.delete();
    arm_copy_write = 0;
  endfunction

  // Both tables read straight from memory: no frame named by two pages, every page in HBM
  // named back by its frame, and no tenant above its quota
  function void scan_tables(string text);
    longint unsigned owner[longint unsigned];
    int unsigned held[NUM_TENANTS];
    foreach (pages[page]) begin
      logic [31:0] entry = remap_entry(page);
      longint unsigned frame = entry[FRAME_W-1:0];
      logic [31:0] back;
      if (!entry[REMAP_IN_HBM]) continue;
      tb_log::check(!owner.exists(frame), $sformatf(
                    "after %s: frame %h named by pages %h and %h",
                    text,
                    frame,
                    owner.exists(
                        frame
                    ) ? owner[frame] : 0,
                    page
                    ));
      owner[frame] = page;
      back = frame_entry(frame);
      tb_log::check(
          usable(frame
          ) && back[FRAME_VALID] && back[PAGE_W-1:0] == page && back[29:26] == entry[27:24],
          $sformatf("after %s: page %h in frame %h, whose entry is %h", text, page, frame, back));
    end
    if (!quota_known) return;
    for (longint unsigned frame = frame_first; frame < frame_first + frame_count; frame++) begin
      logic [31:0] entry = frame_entry(frame);
      if (entry[FRAME_VALID] && !released.exists(frame)) held[entry[29:26]]++;
    end
    foreach (held[t]) begin
      tb_log::check(
          held[t] <= frame_quota[t], $sformatf(
          "after %s: tenant %0d holds %0d frames, quota %0d", text, t, held[t], frame_quota[t]));
    end
  endfunction

  function int unsigned count_in(ref cycle_t times[$], input cycle_t low, input cycle_t high);
    int unsigned count = 0;
    foreach (times[i]) if (times[i] > low && times[i] <= high) count++;
    return count;
  endfunction

  function cycle_t first_in(ref cycle_t times[$], input cycle_t low, input cycle_t high);
    foreach (times[i]) if (times[i] > low && times[i] <= high) return times[i];
    return NEVER;
  endfunction

  // A promotion never reads the frame and never writes DDR5 itself, so those accesses are lanes
  function void promotion_routes(longint unsigned page, longint unsigned frame, cycle_t start,
                                 cycle_t commit);
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      longint unsigned line = page * LINES_PER_PAGE + i;
      longint unsigned hbm_line = frame_line(frame, i);
      cycle_t ddr_reads[$];
      cycle_t ddr_writes[$];
      cycle_t hbm_reads[$];
      cycle_t hbm_writes[$];
      cycle_t copied;
      int unsigned both;
      if (ddr.watched_reads.exists(line)) ddr_reads = ddr.watched_reads[line];
      if (ddr.watched_writes.exists(line)) ddr_writes = ddr.watched_writes[line];
      if (hbm.watched_reads.exists(hbm_line)) hbm_reads = hbm.watched_reads[hbm_line];
      if (hbm.watched_writes.exists(hbm_line)) hbm_writes = hbm.watched_writes[hbm_line];
      copied = first_in(hbm_writes, start, commit);
      if (copied == NEVER) begin
        tb_log::error($sformatf(
                      "page %h committed into frame %h with line %0d never copied", page, frame, i
                      ));
        continue;
      end
      if (count_in(hbm_reads, start, commit) > 0) tb_log::count("all_route_read_copied");
      if (count_in(ddr_reads, start, copied) > 1) tb_log::count("all_route_read_uncopied");
      if (count_in(ddr_writes, start, copied) > 0) tb_log::count("all_route_write_source");
      both = count_in(ddr_writes, copied, commit);
      if (both > 0) tb_log::count("all_route_write_both");
      tb_log::check(both < count_in(hbm_writes, start, commit), $sformatf(
                    "page %h line %0d: %0d DDR5 writes after the copy reached frame %h, but only %0d frame writes",
                    page,
                    i,
                    both,
                    frame,
                    count_in(
                        hbm_writes, start, commit
                    )
                    ));
    end
  endfunction

  // A demotion's copy writes DDR5 and never reads it, so a DDR5 read in flight is a lane read
  function void demotion_routes(longint unsigned page, longint unsigned frame, cycle_t since,
                                cycle_t commit);
    cycle_t copy_begin = NEVER;
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      cycle_t ddr_writes[$];
      cycle_t first;
      longint unsigned line = page * LINES_PER_PAGE + i;
      if (ddr.watched_writes.exists(line)) ddr_writes = ddr.watched_writes[line];
      first = first_in(ddr_writes, since, commit);
      if (first < copy_begin) copy_begin = first;
    end
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      longint unsigned line = page * LINES_PER_PAGE + i;
      longint unsigned hbm_line = frame_line(frame, i);
      cycle_t ddr_reads[$];
      cycle_t ddr_writes[$];
      cycle_t hbm_writes[$];
      cycle_t copied;
      if (ddr.watched_reads.exists(line)) ddr_reads = ddr.watched_reads[line];
      if (ddr.watched_writes.exists(line)) ddr_writes = ddr.watched_writes[line];
      if (hbm.watched_writes.exists(hbm_line)) hbm_writes = hbm.watched_writes[hbm_line];
      copied = first_in(ddr_writes, since, commit);
      if (copied == NEVER) begin
        tb_log::error($sformatf(
                      "page %h demoted from frame %h with line %0d never copied", page, frame, i));
        continue;
      end
      if (count_in(ddr_reads, copied, commit) > 0) tb_log::count("all_demote_read_copied");
      if (count_in(hbm_writes, copy_begin, copied) > 0) tb_log::count("all_demote_write_source");
      if (count_in(ddr_writes, copied, commit) > 0 && count_in(hbm_writes, copied, commit) > 0)
        tb_log::count("all_demote_write_both");
    end
  endfunction
endclass

// Lines of a page whose fills may fail. A partial write beat whose fill fails is not applied and
// a write-back that cannot be translated is lost with WB_ERR, and the testbench learns of either
// only from the response or the fault, so reads are not judged until those have been seen.
class tb_line_doubt;
  longint unsigned page;
  cycle_t opened;
  cycle_t release_at;
endclass

class tb_all_tests extends tb_iso_tests;
  static
  string
  ALWAYS_REACHED[$] = '{
      "all_route_read_copied",
      "all_route_read_uncopied",
      "all_route_write_source",
      "all_route_write_both",
      "all_demote_read_copied",
      "all_demote_write_source",
      "all_demote_write_both",
      "all_dirty_evict_in_copy",
      "all_walk_near_commit",
      "all_quota_reached"
  };
  tb_all_watch watch;
  longint unsigned pages[$];
  line_t page_sets[$][$];
  line_t all_lines[$];
  int unsigned frames;
  bit flips;

  // Last software flip started, until FLIP_STATUS shows it ended
  bit flip_open;
  longint unsigned flip_page;
  bit flip_to_device;
  bit hot_pages[longint unsigned];

  // Configuration, kept to be written again after a reset
  int unsigned way_mask[NUM_TENANTS];
  int unsigned mshr_min[NUM_TENANTS];
  int unsigned mshr_max[NUM_TENANTS];
  int unsigned hot_threshold[NUM_TENANTS];
  int unsigned hot_quota[NUM_TENANTS];
  int unsigned frame_quota[NUM_TENANTS];
  int unsigned frame_min[NUM_TENANTS];
  int unsigned ingress_rate[NUM_TENANTS];
  int unsigned ingress_depth[NUM_TENANTS];
  int unsigned mig_rate[NUM_TENANTS];
  int unsigned mig_depth[NUM_TENANTS];
  int unsigned watermark;
  int unsigned epoch;
  cycle_t budget_start;

  // Commits seen up to the last reset, which clears the counters
  int unsigned promotions_before[NUM_TENANTS];
  int unsigned demotions_before[NUM_TENANTS];

  // Errors and faults
  tb_error_window windows[$];
  tb_timed_fault_t faults_seen[$];
  bit fault_overflow;
  cycle_t overflow_seen[$];
  bit errors_on;
  tb_line_doubt doubts[$];

  function new(tb_env env);
    super.new(env);
  endfunction

  task run_other(string name);
    case (name)
      "tier_all_random": tier_all_random();
      "tier_reset_mid": tier_reset_mid();
      default: super.run_other(name);
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Set-up

  function void install_watch();
    watch = new(env.ctx.hbm, env.ctx.ddr, env.ctx);
    watch.trace = env.ctx.tiers.trace;
    watch.bias = env.ctx.bias;
    env.ctx.tiers = watch;
    foreach (env.hbm[p]) env.hbm[p].watch = watch;
    env.ctx.hbm.keep_failures = 1;
    env.ctx.ddr.keep_failures = 1;
  endfunction

  // Pages 256 apart share their banks and sets, so their lines fight over the few ways
  function void make_pages(int unsigned count);
    longint unsigned base = (fresh_page() % ((64'd1 << PAGE_W) - (64'd1 << 16))) & ~64'd255;
    for (int k = 0; k < count; k++) begin
      longint unsigned page = base + ALL_PAGE_SPACING * k;
      bit taken[int];
      line_t chosen[$];
      pages.push_back(page);
      watch.pages[page] = 1;
      used_groups[page/ENTRIES_PER_TABLE_LINE] = 1;
      while (taken.size() < ALL_LINES_PER_PAGE) taken[pick(LINES_PER_PAGE)] = 1;
      foreach (taken[i]) begin
        chosen.push_back(page_line(page, i));
        all_lines.push_back(page_line(page, i));
        env.preload(page_line(page, i), random_line());
      end
      page_sets.push_back(chosen);
      for (int i = 0; i < LINES_PER_PAGE; i++) env.ctx.ddr.watched[page_line(page, i)] = 1;
      env.ctx.hbm.watched[watch.remap_line(page)] = 1;
    end
  endfunction

  // A few pages start device-biased, so promotions must keep the bias
  function void bias_some_pages(int unsigned count);
    for (int k = 0; k < count; k++) begin
      longint unsigned page = pages[pick(pages.size())];
      env.ctx.hbm.poke_word((longint'(RESET_REMAP_BASE) << PAGE_OFFSET_W) + 4 * page, remap_word(
                            0, 1, 0, 0));
      env.ctx.bias.set_bias(page, 1);
    end
  endfunction

  function void randomize_config();
    int unsigned min_sum = 0;
    int unsigned frame_min_sum = 0;
    frames = 16 + pick(13);
    watermark = 3 + pick(6);
    epoch = 1024 + pick(3073);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      int unsigned ways = 1 + pick(4);
      way_mask[t] = 0;
      while ($countones(way_mask[t]) < ways) way_mask[t] |= 1 << pick(16);
      mshr_min[t] = pick(9);
      min_sum += mshr_min[t];
      mshr_max[t] = mshr_min[t] + 8 + pick(121 - mshr_min[t]);
      if (mshr_max[t] > 128) mshr_max[t] = 128;
      hot_threshold[t] = chance(10) ? 0 : 8 + pick(25);
      hot_quota[t] = 64 + pick(961);
      frame_quota[t] = 1 + pick(5);
      frame_min[t] = 0;
      if (chance(25) && frame_min_sum + 2 <= frames / 2) begin
        frame_min[t] = 1 + pick(2);
        if (frame_min[t] > frame_quota[t]) frame_min[t] = frame_quota[t];
        frame_min_sum += frame_min[t];
      end
      ingress_rate[t] = chance(50) ? 0 : 256 + pick(1793);
      ingress_depth[t] = 64 + pick(449);
      mig_rate[t] = chance(40) ? 0 : 128 + pick(897);
      mig_depth[t] = 64 + pick(193);
    end
    tb_log::check(min_sum <= 128, $sformatf("MSHR minimums add up to %0d", min_sum));
  endfunction

  task write_config();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      env.set_tenant(t, TREG_WAY_MASK, way_mask[t]);
      env.set_tenant(t, ALL_TREG_MSHR_MIN, mshr_min[t]);
      env.set_tenant(t, ALL_TREG_MSHR_MAX, mshr_max[t]);
      env.set_tenant(t, TREG_HOT_THRESHOLD, hot_threshold[t]);
      env.set_tenant(t, TREG_HOT_QUOTA, hot_quota[t]);
      env.set_tenant(t, TREG_FRAME_QUOTA, frame_quota[t]);
      env.set_tenant(t, TREG_FRAME_MIN, frame_min[t]);
      env.set_tenant(t, ALL_TREG_INGRESS_RATE, ingress_rate[t]);
      env.set_tenant(t, ALL_TREG_INGRESS_DEPTH, ingress_depth[t]);
      env.set_tenant(t, TREG_MIG_RATE, mig_rate[t]);
      env.set_tenant(t, TREG_MIG_DEPTH, mig_depth[t]);
    end
    budget_start = env.now;
    env.apb.write(REG_FREE_WATERMARK, watermark);
    env.apb.write(REG_EPOCH_CYCLES, epoch);
    env.apb.write(REG_TIER_CTRL, TIER_PROMOTE | TIER_DEMOTE);
  endtask

  function void print_config();
    $display("tier_all: %0d frames, watermark %0d, epoch %0d, %0d pages, flips %0d, errors %0d",
             frames, watermark, epoch, pages.size(), flips, errors_on);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      $display(
          "tier_all: tenant %0d ways %h mshr %0d..%0d threshold %0d hot quota %0d frames %0d..%0d ingress %0d/%0d migration %0d/%0d",
          t, way_mask[t], mshr_min[t], mshr_max[t], hot_threshold[t], hot_quota[t], frame_min[t],
          frame_quota[t], ingress_rate[t], ingress_depth[t], mig_rate[t], mig_depth[t]);
    end
  endfunction

  function void random_knobs();
    int unsigned low = 4 + pick(17);
    env.set_memory_latency(low, low + 30 + pick(91), 50 + pick(46), 0);
    foreach (env.dev[p]) begin
      env.dev[p].random_tenant  = 1;
      env.dev[p].valid_percent  = 60 + pick(41);
      env.dev[p].rready_percent = 60 + pick(41);
      env.dev[p].bready_percent = 60 + pick(41);
    end
  endfunction

  // Traffic on a random third of the pages, so the others cool down and get demoted
  function void pick_hot_pages();
    env.dev_set.lines.delete();
    env.host_set.lines.delete();
    hot_pages.delete();
    foreach (page_sets[k]) begin
      if (!chance(33)) continue;
      hot_pages[pages[k]] = 1;
      foreach (page_sets[k][i]) begin
        env.dev_set.lines.push_back(page_sets[k][i]);
        if (!env.ctx.device_biased(page_sets[k][i])) env.host_set.lines.push_back(page_sets[k][i]);
      end
    end
    if (env.dev_set.lines.size() == 0) env.dev_set.lines = page_sets[0];
    if (env.host_set.lines.size() == 0) env.host_set.lines = env.dev_set.lines;
  endfunction

  // -------------------------------------------------------------------------
  // Faults

  task pop_faults();
    logic [APB_DATA_W-1:0] count;
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] line;
    logic [APB_DATA_W-1:0] status;
    env.apb.read(REG_FAULT_COUNT, count);
    for (int unsigned i = 0; i < count[4:0]; i++) begin
      tb_timed_fault_t fault;
      env.apb.read(REG_FAULT_INFO, info);
      env.apb.read(REG_FAULT_LINE, line);
      env.apb.write(REG_FAULT_POP, 32'h1);
      tb_log::check(info[31], "fault entry with valid clear");
      fault.at = env.now;
      fault.kind = akm_fault_e'(info[3:0]);
      fault.source = info[11:8];
      fault.tenant = info[19:16];
      fault.line = line;
      faults_seen.push_back(fault);
      if (fault.kind == FLT_HOST_BIAS && flips) judge_host_bias(fault);
    end
    env.apb.read(REG_INT_STATUS, status);
    if (status[INT_FAULT_OVERFLOW]) begin
      fault_overflow = 1;
      overflow_seen.push_back(env.now);
      env.apb.write(REG_INT_STATUS, 32'h1 << INT_FAULT_OVERFLOW);
    end
  endtask

  // A HOST_BIAS must name a host request that could have found its page device-biased
  function void judge_host_bias(tb_timed_fault_t fault);
    tb_log::check(env.ctx.bias.host_bias_fault_ok(fault.line, fault.tenant, fault.source),
                  $sformatf(
                  "HOST_BIAS source %0d tenant %0d line %h at %0d matches no host request to a device-biased page",
                  fault.source,
                  fault.tenant,
                  fault.line,
                  fault.at
                  ));
    env.ctx.bias.fault_needed.delete(page_of(fault.line));
    tb_log::count("flip_host_bias_fault");
  endfunction

  function bit same_table_line(longint unsigned page_a, longint unsigned page_b);
    return page_a / ENTRIES_PER_TABLE_LINE == page_b / ENTRIES_PER_TABLE_LINE;
  endfunction

  function bit fault_near(tb_timed_fault_t fault, cycle_t failed_at);
    return fault.at + ALL_FAULT_LOOKBACK >= failed_at;
  endfunction

  // Whether a fault is one that the failed access must raise, as the error tables name them
  function bit explains(tb_timed_fault_t fault, tb_mem_failure_t failure, bit is_hbm);
    longint unsigned fault_page = page_of(fault.line);
    if (!fault_near(fault, failure.at)) return 0;
    if (!is_hbm) begin
      return fault.kind == FLT_FILL_ERR && fault.line == failure.line
          || fault.kind == FLT_COPY_ERR && fault_page == page_of(line_t'(failure.line)) ||
          fault.kind == FLT_WB_ERR && fault.line == failure.line;
    end
    if (watch.in_remap_table(failure.line)) begin
      longint unsigned first = (failure.line - (watch.remap_base << LINE_IN_PAGE_W))
          * ENTRIES_PER_TABLE_LINE;
      if (fault_page < first || fault_page >= first + ENTRIES_PER_TABLE_LINE) return 0;
      if (failure.is_write) return fault.kind inside {FLT_COPY_ERR, FLT_FLIP_ERR};
      return fault.kind inside {FLT_WALK_ERR, FLT_FILL_ERR, FLT_WB_ERR, FLT_COPY_ERR, FLT_FLIP_ERR};
    end
    if (watch.in_frame_table(
            failure.line
        ) || failure.line >= watch.bitmap_line(
            watch.frame_first
        ) && failure.line <= watch.bitmap_line(
            watch.frame_first + watch.frame_count
        )) begin
      return fault.kind == FLT_FRAME_ERR && fault.source == FSRC_FRAME;
    end
    begin
      longint unsigned frame = failure.line >> LINE_IN_PAGE_W;
      line_t lane_line = line_t'(fault_page * LINES_PER_PAGE + failure.line % LINES_PER_PAGE);
      if (!watch.frame_held_by(frame, fault_page)) return 0;
      if (fault.kind == FLT_COPY_ERR) return 1;
      if (failure.is_write) return fault.kind == FLT_WB_ERR && fault.line == lane_line;
      return fault.kind == FLT_FILL_ERR && fault.line == lane_line;
    end
  endfunction

  function bit injected_for(tb_timed_fault_t fault);
    foreach (env.ctx.hbm.failures[i]) if (explains(fault, env.ctx.hbm.failures[i], 1)) return 1;
    foreach (env.ctx.ddr.failures[i]) if (explains(fault, env.ctx.ddr.failures[i], 0)) return 1;
    return 0;
  endfunction

  function string failure_text(tb_mem_failure_t failure, bit is_hbm);
    return $sformatf(
        "%s %s of line %h at %0d",
        is_hbm ? "HBM" : "DDR5",
        failure.is_write ? "write" : "read",
        failure.line,
        failure.at
    );
  endfunction

  // Every fault has an injected error behind it, and every failed access raised its fault
  function void match_faults();
    int unsigned kinds[string];
    foreach (faults_seen[i]) begin
      tb_timed_fault_t fault = faults_seen[i];
      string name = fault.kind.name();
      kinds[name] = kinds.exists(name) ? kinds[name] + 1 : 1;
      if (fault.kind == FLT_HOST_BIAS && flips) continue;
      tb_log::check(injected_for(fault), $sformatf(
                    "fault %s source %0d line %h at %0d with no injected error behind it",
                    fault.kind.name(),
                    fault.source,
                    fault.line,
                    fault.at
                    ));
    end
    foreach (kinds[name]) $display("tier_all: %0d %s faults", kinds[name], name);
    $display("tier_all: %0d failed HBM accesses, %0d failed DDR5 accesses, overflow %0d",
             env.ctx.hbm.failures.size(), env.ctx.ddr.failures.size(), fault_overflow);
    if (watch.trace) begin
      foreach (env.ctx.hbm.failures[i])
      $display("tier_all: %s", failure_text(env.ctx.hbm.failures[i], 1));
      foreach (env.ctx.ddr.failures[i])
      $display("tier_all: %s", failure_text(env.ctx.ddr.failures[i], 0));
    end
    if (fault_overflow) begin
      $display(
          "tier_all: the fault queue overflowed %0d times, so failures up to %0d cycles before are not matched",
          overflow_seen.size(), ALL_FAULT_LOOKBACK);
    end
    foreach (env.ctx.hbm.failures[i]) note_raised(env.ctx.hbm.failures[i], 1);
    foreach (env.ctx.ddr.failures[i]) note_raised(env.ctx.ddr.failures[i], 0);
  endfunction

  function void note_raised(tb_mem_failure_t failure, bit is_hbm);
    bit found = 0;
    string point = "";
    foreach (overflow_seen[i]) begin
      if (overflow_seen[i] >= failure.at && overflow_seen[i] <= failure.at + ALL_FAULT_LOOKBACK) begin
        return;
      end
    end
    foreach (faults_seen[i]) begin
      if (explains(faults_seen[i], failure, is_hbm)) begin
        found = 1;
        if (faults_seen[i].kind == FLT_COPY_ERR) point = copy_abort_cover(failure, is_hbm);
        else if (faults_seen[i].kind == FLT_FRAME_ERR) point = "all_frame_error";
        else if (faults_seen[i].kind == FLT_WALK_ERR) point = "all_walk_error";
        else if (faults_seen[i].kind == FLT_FLIP_ERR) point = "all_flip_error";
        break;
      end
    end
    tb_log::check(found, $sformatf("%s raised no fault", failure_text(failure, is_hbm)));
    if (point != "") tb_log::count(point);
  endfunction

  function string copy_abort_cover(tb_mem_failure_t failure, bit is_hbm);
    if (!is_hbm) return failure.is_write ? "all_abort_demote_copy_write" : "all_abort_copy_read";
    if (watch.in_remap_table(failure.line)) begin
      return failure.is_write ? "all_abort_remap_write" : "all_abort_remap_read";
    end
    return failure.is_write ? "all_abort_copy_write" : "all_abort_demote_copy_read";
  endfunction

  // -------------------------------------------------------------------------
  // Error windows

  function void allow_fill_errors(longint unsigned page);
    env.ctx.fail_pages[page] = 1;
    allow_abort(page);
  endfunction

  // An operation of the page may abort, so its source lines may see a write over a copy read
  function void allow_abort(longint unsigned page);
    logic [31:0] entry = watch.remap_entry(page);
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      env.ctx.ddr.write_over_read_ok[page_line(page, i)] = 1;
      if (entry[REMAP_IN_HBM]) begin
        env.ctx.hbm.write_over_read_ok[watch.frame_line(entry[FRAME_W-1:0], i)] = 1;
      end
    end
  endfunction

  function void open_window(string kind, tb_sparse_mem mem, bit on_write, int unsigned length,
                            longint unsigned lines[$]);
    tb_error_window window = new();
    window.kind = kind;
    window.mem = mem;
    window.on_write = on_write;
    window.lines = lines;
    window.close_at = env.now + length;
    window.apply();
    windows.push_back(window);
    $display("tier_all %0d: %s errors on %0d %s lines from %h for %0d cycles", env.now, kind,
             lines.size(), mem.name, lines[0], length);
    tb_log::count({"all_inject_", kind});
  endfunction

  function void close_windows(bit all);
    for (int i = windows.size() - 1; i >= 0; i--) begin
      if (all || windows[i].close_at <= env.now) begin
        windows[i].remove();
        windows.delete(i);
      end
    end
    if (all) watch.clear_failing_frames();
  endfunction

  // A page in DDR5 or in HBM, hot in this phase or not, as close to the wish as there is
  function longint unsigned random_page(bit want_hbm, bit want_hot);
    longint unsigned chosen  [$];
    longint unsigned fallback[$];
    foreach (pages[k]) begin
      logic [31:0] entry = watch.remap_entry(pages[k]);
      if (entry[REMAP_IN_HBM] != want_hbm) continue;
      fallback.push_back(pages[k]);
      if (hot_pages.exists(pages[k]) == want_hot) chosen.push_back(pages[k]);
    end
    if (chosen.size() > 0) return chosen[pick(chosen.size())];
    return fallback.size() == 0 ? pages[0] : fallback[pick(fallback.size())];
  endfunction

  // A page that a demotion is copying, or else a cold page in HBM
  function longint unsigned demoting_page();
    foreach (pages[k]) begin
      logic [31:0] entry = watch.remap_entry(pages[k]);
      cycle_t since = watch.changed_at.exists(pages[k]) ? watch.changed_at[pages[k]] : 0;
      if (!entry[REMAP_IN_HBM]) continue;
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        line_t line = page_line(pages[k], i);
        if (env.ctx.ddr.write_at.exists(line) && env.ctx.ddr.write_at[line] > since)
          return pages[k];
      end
    end
    return random_page(1, 0);
  endfunction

  // A page whose promotion copy is running, or else any page
  function longint unsigned copying_page();
    longint unsigned chosen[$];
    foreach (watch.copy_start[page]) chosen.push_back(page);
    return chosen.size() == 0 ? pages[pick(pages.size())] : chosen[pick(chosen.size())];
  endfunction

  // One error of a random kind on the working set or the tables
  function void inject_error();
    longint unsigned lines[$];
    int unsigned length = 300 + pick(900);
    case (pick(
        7
    ))
      0: begin
        longint unsigned page = random_page(0, 1);
        allow_fill_errors(page);
        doubt_page(page, length);
        for (int i = 0; i < LINES_PER_PAGE; i++) lines.push_back(page_line(page, i));
        open_window("copy_read", env.ctx.ddr, 0, length, lines);
      end
      1: begin
        longint unsigned page = demoting_page();
        logic [31:0] entry = watch.remap_entry(page);
        if (!entry[REMAP_IN_HBM]) return;
        allow_fill_errors(page);
        doubt_page(page, length);
        for (int i = 0; i < LINES_PER_PAGE; i++) begin
          lines.push_back(watch.frame_line(entry[FRAME_W-1:0], i));
        end
        open_window("frame_read", env.ctx.hbm, 0, length, lines);
      end
      2: begin
        watch.arm_copy_write = 1;
        tb_log::count("all_inject_copy_write");
      end
      3: begin
        longint unsigned page = chance(50) ? random_page(0, 1) : copying_page();
        foreach (pages[k]) if (same_table_line(pages[k], page)) allow_fill_errors(pages[k]);
        lines.push_back(watch.remap_line(page));
        open_window("remap_read", env.ctx.hbm, 0, length, lines);
        foreach (pages[k]) if (same_table_line(pages[k], page)) doubt_page(pages[k], length);
      end
      4: begin
        longint unsigned page = copying_page();
        lines.push_back(watch.remap_line(page));
        open_window("remap_write", env.ctx.hbm, 1, length, lines);
        foreach (pages[k]) if (same_table_line(pages[k], page)) allow_abort(pages[k]);
      end
      5: begin
        longint unsigned frame = watch.frame_first + pick(frames);
        lines.push_back(watch.frame_table_line(frame));
        open_window("frame_table_write", env.ctx.hbm, 1, length, lines);
      end
      default: begin
        lines.push_back(watch.bitmap_line(watch.frame_first + pick(frames)));
        open_window("bitmap", env.ctx.hbm, chance(50), length, lines);
      end
    endcase
  endfunction

  function void doubt_page(longint unsigned page, int unsigned length);
    tb_line_doubt doubt = new();
    doubt.page = page;
    doubt.opened = env.now;
    doubt.release_at = env.now + length + ALL_SERVICE_CYCLES + 800;
    for (int i = 0; i < LINES_PER_PAGE; i++) env.ctx.model.doubt(page_line(page, i));
    doubts.push_back(doubt);
  endfunction

  // A line whose write-back was lost may hold any value it held before, the others are exact again.
  // A WB_ERR that found the fault queue full was dropped, so after an overflow during the doubt
  // every line of the page counts as lost.
  function void release_doubts(bit all);
    for (int d = doubts.size() - 1; d >= 0; d--) begin
      bit overflowed = 0;
      if (!all && doubts[d].release_at > env.now) continue;
      foreach (overflow_seen[o]) if (overflow_seen[o] >= doubts[d].opened) overflowed = 1;
      if (overflowed) tb_log::count("all_doubt_overflow");
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        line_t line = page_line(doubts[d].page, i);
        bit lost = 0;
        foreach (faults_seen[f]) begin
          if (faults_seen[f].kind == FLT_WB_ERR && faults_seen[f].line == line
              && faults_seen[f].at >= doubts[d].opened) begin
            lost = 1;
          end
        end
        if (lost || overflowed) begin
          env.ctx.model.end_doubt(line);
          if (lost) tb_log::count("all_walk_write_back_lost");
        end else begin
          tb_line_state state = env.ctx.model.state_of(line);
          state.in_doubt = 0;
        end
      end
      doubts.delete(d);
    end
  endfunction

  // Frames whose frame table entry write failed stay out of use until the next rebuild
  function int unsigned frames_out_of_use();
    bit lost[longint unsigned];
    foreach (env.ctx.hbm.failures[i]) begin
      tb_mem_failure_t failure = env.ctx.hbm.failures[i];
      if (!failure.is_write || !watch.in_frame_table(failure.line)) continue;
      for (int j = 0; j < ENTRIES_PER_TABLE_LINE; j++) begin
        longint unsigned frame = (failure.line - (watch.frame_table_base << LINE_IN_PAGE_W))
            * ENTRIES_PER_TABLE_LINE + j;
        if (failure.strb[4*j+:4] != 0 && watch.usable(
                frame
            ) && !watch.page_of_frame.exists(
                frame
            )) begin
          lost[frame] = 1;
        end
      end
    end
    return lost.size();
  endfunction

  // -------------------------------------------------------------------------
  // Flips

  task flip(longint unsigned page, bit to_device, int unsigned tenant, output bit started);
    logic [APB_DATA_W-1:0] status;
    started = 0;
    env.apb.read(REG_FLIP_STATUS, status);
    if (status[ALL_FLIP_BUSY]) return;
    end_open_flip(status);
    started = 1;
    flip_open = 1;
    flip_page = page;
    flip_to_device = to_device;
    env.ctx.bias.software_flip(page, to_device, env.now);
    env.apb.write(REG_FLIP_PAGE, 32'(page));
    env.apb.write(
        REG_FLIP_CMD,
        (1 << ALL_FLIP_START) | (32'(to_device) << ALL_FLIP_TO_DEVICE) | (32'(tenant) << 4));
    tb_log::count(to_device ? "all_flip_cmd_to_device" : "all_flip_cmd_to_host");
  endtask

  // The last software flip has ended once FLIP_STATUS shows DONE or ERROR with BUSY clear. A
  // flip that changed the table has left the bias model already, so this only drops one that
  // ended without a change.
  function void end_open_flip(logic [APB_DATA_W-1:0] status);
    if (!flip_open || status[ALL_FLIP_BUSY] || !(status[ALL_FLIP_DONE] || status[ALL_FLIP_ERROR]))
      return;
    env.ctx.bias.software_flip_ended(flip_page, flip_to_device);
    flip_open = 0;
  endfunction

  // A reset ends every flip, asked for by software or by host requests. Faults that the reset
  // may have cleared before they were read are no longer required.
  function void forget_flips();
    env.ctx.bias.to_device_asked.delete();
    env.ctx.bias.to_host_asked.delete();
    env.ctx.bias.host_asked.delete();
    env.ctx.bias.fault_needed.delete();
    flip_open = 0;
  endfunction

  task wait_flip_end(string when);
    logic [APB_DATA_W-1:0] status;
    int unsigned waited = 0;
    if (!flip_open) return;
    do begin
      env.apb.read(REG_FLIP_STATUS, status);
      if (!status[ALL_FLIP_BUSY]) break;
      env.cycles(20);
      waited += 20;
    end while (waited < 20000);
    tb_log::check(!status[ALL_FLIP_BUSY], $sformatf(
                  "%s: flip of page %h still busy after %0d cycles", when, flip_page, waited));
    end_open_flip(status);
  endtask

  // A host request to a device-biased page, which must flip the page back first
  function void host_to_device_page();
    line_t line;
    longint unsigned biased[$];
    foreach (watch.pages[page]) if (env.ctx.bias.device_biased(page)) biased.push_back(page);
    if (biased.size() == 0) return;
    line = page_line(biased[pick(biased.size())], pick(LINES_PER_PAGE));
    if (env.host.line_of_cache(line).req != null || env.host.state_of(line) != HOST_I) return;
    void'(env.host.random_request(chance(50) ? HREQ_RDSHARED : HREQ_RDOWN, line));
    tb_log::count("all_host_to_device_page");
  endfunction

  // -------------------------------------------------------------------------
  // Monitors running beside the test

  // The host never holds a line of a page the remap table calls device-biased, and a DirtyEvict
  // sent during a promotion's copy is counted
  task watch_every_cycle();
    forever begin
      @(posedge env.sys.clk);
      if (!env.sys.rst_n) continue;
      foreach (watch.pages[page]) begin
        logic [31:0] entry = watch.remap_entry(page);
        if (!env.ctx.bias.device_biased(page) || !entry[REMAP_BIAS]) continue;
        for (int i = 0; i < LINES_PER_PAGE; i++) begin
          line_t line = page_line(page, i);
          tb_host_state_e state = env.host.state_of(line);
          tb_log::check(
              state == HOST_I, $sformatf(
              "host holds line %h in state %s while its page is device-biased", line, state.name()
              ));
        end
      end
      foreach (env.host.ports[p]) begin
        virtual tb_host_if vif = env.host.ports[p].vif;
        if (vif.rx_req_valid && vif.rx_req_opcode == 3'(HREQ_DIRTYEVICT) && watch.copy_start.exists(
                page_of(vif.rx_req_line)
            )) begin
          tb_log::count("all_dirty_evict_in_copy");
        end
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Steps shared by both tests

  // Deliberate faults in this test's own checkers (+ALL_SELFCHECK=<kind>), which must fail the run
  task plant_selfcheck();
    string kind;
    if (!$value$plusargs("ALL_SELFCHECK=%s", kind)) return;
    $display("selfcheck: %s armed, this run must fail", kind);
    fork
      begin
        env.cycles(15000);
        case (kind)
          "frame_twice": begin
            longint unsigned in_hbm = random_page(1, 0);
            longint unsigned in_ddr = random_page(0, 0);
            env.ctx.hbm.poke_word((longint'(RESET_REMAP_BASE) << PAGE_OFFSET_W) + 4 * in_ddr,
                                  watch.remap_entry(in_hbm));
            $display("selfcheck: page %h now names the frame of page %h", in_ddr, in_hbm);
            watch.scan_tables("the self-check");
          end
          "host_bias": begin
            foreach (env.host.cache[line]) begin
              if (env.host.cache[line].state != HOST_I && watch.pages.exists(page_of(line))) begin
                logic [31:0] entry = watch.remap_entry(page_of(line));
                entry[REMAP_BIAS] = 1;
                env.ctx.hbm.poke_word((longint'(RESET_REMAP_BASE) << PAGE_OFFSET_W) + 4 * page_of(
                                      line), entry);
                env.ctx.bias.set_bias(page_of(line), 1);
                $display("selfcheck: page of host line %h made device-biased", line);
                break;
              end
            end
          end
          "quota": begin
            for (int t = 0; t < NUM_TENANTS; t++) watch.frame_quota[t] = 0;
            $display("selfcheck: every quota the checker knows set to zero");
            watch.scan_tables("the self-check");
          end
          default: tb_log::error($sformatf("unknown self-check '%s'", kind));
        endcase
      end
    join_none
  endtask

  task set_up(int unsigned page_count);
    flips = $test$plusargs("FLIPS");
    errors_on = !$test$plusargs("NO_ERRORS");
    install_watch();
    randomize_config();
    make_pages(page_count);
    bias_some_pages(2);
    random_knobs();
    print_config();
    for (
        longint unsigned frame = RESET_FRAME_FIRST; frame < RESET_FRAME_FIRST + frames; frame++
    ) begin
      for (int i = 0; i < LINES_PER_PAGE; i++) env.ctx.hbm.watched[watch.frame_line(frame, i)] = 1;
    end
    env.ctx.model.track_history = 1;
    env.start_tiered(RESET_FRAME_FIRST, frames);
    write_config();
    fork
      watch_every_cycle();
    join_none
    plant_selfcheck();
  endtask

  // One service step: faults popped, error windows opened and closed, flips started
  task service(int unsigned error_percent, int unsigned flip_percent);
    pop_faults();
    close_windows(0);
    release_doubts(0);
    if (errors_on && chance(error_percent)) inject_error();
    if (flips && chance(flip_percent)) begin
      longint unsigned page = pages[pick(pages.size())];
      bit started;
      flip(page, !env.ctx.bias.device_biased(page), pick(NUM_TENANTS), started);
    end
    if (flips && chance(flip_percent)) host_to_device_page();
  endtask

  task run_traffic(int unsigned cycles, int unsigned phase_cycles);
    cycle_t stop = env.now + cycles;
    cycle_t next_phase = env.now;
    env.random_traffic(1);
    while (env.now < stop) begin
      cycle_t step_end = env.now + ALL_SERVICE_CYCLES;
      if (env.now >= next_phase) begin
        pick_hot_pages();
        next_phase = env.now + phase_cycles;
      end
      service(6, 10);
      while (env.now + 25 < step_end) begin
        env.cycles(20);
        if (windows.size() > 0 || doubts.size() > 0) pop_faults();
      end
      if (env.now < step_end) env.cycles(step_end - env.now);
    end
  endtask

  // Everything stopped and quiet, errors removed, and every line read back
  task settle();
    env.drain();
    if (flips) wait_flip_end("settle");
    close_windows(1);
    env.apb.write(REG_TIER_CTRL, 0);
    env.wait_memory_quiet(3000);
    pop_faults();
    release_doubts(1);
    env.sweep(all_lines);
    env.wait_memory_quiet(1000);
    pop_faults();
    if (flips) check_bias_faults_seen("settle");
  endtask

  // At rest: tables agree both ways except for frames whose own entry write failed
  function void check_tables_at_rest(string when, bit allow_lost);
    watch.check_agreement(when);
    for (
        longint unsigned frame = watch.frame_first; frame < watch.frame_first + frames; frame++
    ) begin
      logic [31:0] entry = watch.frame_entry(frame);
      logic [31:0] back;
      if (!entry[FRAME_VALID]) continue;
      back = watch.remap_entry(entry[PAGE_W-1:0]);
      if (back[REMAP_IN_HBM] && back[FRAME_W-1:0] == frame) continue;
      if (allow_lost && frame_write_failed(frame)) continue;
      tb_log::error($sformatf(
                    "%s: frame %h names page %h, whose remap entry is %h",
                    when,
                    frame,
                    entry[PAGE_W-1:0],
                    back
                    ));
    end
  endfunction

  function bit frame_write_failed(longint unsigned frame);
    foreach (env.ctx.hbm.failures[i]) begin
      tb_mem_failure_t failure = env.ctx.hbm.failures[i];
      int unsigned j = frame % ENTRIES_PER_TABLE_LINE;
      if (failure.is_write && failure.line == watch.frame_table_line(
              frame
          ) && failure.strb[4*j+:4] != 0) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function int unsigned pages_in_hbm();
    int unsigned count = 0;
    foreach (pages[k]) begin
      logic [31:0] entry = watch.remap_entry(pages[k]);
      if (entry[REMAP_IN_HBM]) count++;
    end
    return count;
  endfunction

  task expect_alloc_status(int unsigned lost, string when);
    logic [APB_DATA_W-1:0] status;
    int unsigned want = frames - pages_in_hbm() - lost;
    env.apb.read(REG_ALLOC_STATUS, status);
    tb_log::check(status[ALLOC_REBUILD_DONE] && env.free_frames_of(status) == want, $sformatf(
                  "%s: ALLOC_STATUS %h, want REBUILD_DONE and %0d free frames (%0d in HBM, %0d out of use)",
                  when,
                  status,
                  want,
                  pages_in_hbm(),
                  lost
                  ));
  endtask

  // PROMOTIONS and DEMOTIONS of every tenant against the commits seen since the last reset
  task check_counters();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [APB_DATA_W-1:0] promotions;
      logic [APB_DATA_W-1:0] demotions;
      env.read_tenant(t, TREG_PROMOTIONS, promotions);
      env.read_tenant(t, TREG_DEMOTIONS, demotions);
      tb_log::check(promotions == watch.promotions[t] - promotions_before[t], $sformatf(
                    "tenant %0d PROMOTIONS %0d, commits seen since the reset %0d",
                    t,
                    promotions,
                    watch.promotions[t] - promotions_before[t]
                    ));
      tb_log::check(demotions == watch.demotions[t] - demotions_before[t], $sformatf(
                    "tenant %0d DEMOTIONS %0d, commits seen since the reset %0d",
                    t,
                    demotions,
                    watch.demotions[t] - demotions_before[t]
                    ));
    end
  endtask

  // Committed lines of every tenant within DEPTH + RATE * n / 256, flips included
  function void check_budget();
    longint unsigned window = env.now - budget_start;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      longint unsigned moved;
      longint unsigned depth = mig_depth[t] < 64 ? 64 : mig_depth[t];
      if (mig_rate[t] == 0) continue;
      moved = 64 * (watch.promotions[t] + watch.demotions[t]);
      tb_log::check(moved <= depth + mig_rate[t] * window / 256, $sformatf(
                    "tenant %0d committed %0d lines of migration in %0d cycles, budget %0d",
                    t,
                    moved,
                    window,
                    depth + mig_rate[t] * window / 256
                    ));
    end
  endfunction

  // Reset now, with a device read waiting on every port for the first cycle of traffic enable,
  // then the frames, the rebuild and the configuration again
  task reset_and_rebuild(string when);
    cycle_t enable_edge;
    cycle_t reset_at;
    int unsigned cleared = 0;
    line_t first_reads[$];
    close_windows(1);
    pop_faults();
    release_doubts(1);
    foreach (env.dev[p]) first_reads.push_back(all_lines[pick(all_lines.size())]);
    env.random_traffic(0);
    foreach (env.dev[p]) env.dev[p].valid_percent = 100;
    env.sys.rst_n <= 1'b0;
    reset_at = env.now;
    env.cycles(2 + pick(20));
    env.sys.rst_n <= 1'b1;
    env.cycles(1);
    watch.copy_start.delete();
    watch.copy_frame.delete();
    promotions_before = watch.promotions;
    demotions_before  = watch.demotions;
    foreach (env.dev[p]) begin
      env.dev[p].first_ar_accept = NEVER;
      void'(env.dev[p].read_line(first_reads[p], 6, AXI_USER_W'(pick(NUM_TENANTS))));
    end
    env.set_frames(RESET_FRAME_FIRST, frames);
    env.wait_traffic(5000);
    enable_edge = env.ctx.ready_edge[0] > env.ctx.ready_edge[1] ? env.ctx.ready_edge[0] :
                  env.ctx.ready_edge[1];
    env.cycles(20);
    foreach (env.dev[p]) begin
      tb_log::check(
          env.dev[p].first_ar_accept != NEVER && env.dev[p].first_ar_accept <= enable_edge + 3,
          $sformatf(
          "%s: port %0d first AR taken at %0d, traffic enabled at %0d",
          when,
          p,
          env.dev[p].first_ar_accept,
          enable_edge
          ));
    end
    env.wait_rebuild();
    foreach (watch.frame_events[i]) begin
      if (watch.frame_events[i].at > reset_at && !watch.frame_events[i].new_entry[FRAME_VALID]
          && watch.frame_events[i].old_entry[FRAME_VALID]) begin
        cleared++;
      end
    end
    if (cleared > 0) tb_log::count("all_rebuild_orphan_cleared");
    $display("tier_all %0d: rebuild %s done, %0d valid frame entries cleared", env.now, when,
             cleared);
    env.drain();
    env.wait_memory_quiet(500);
    pop_faults();
    forget_flips();
    check_tables_at_rest({"after the rebuild ", when}, 0);
    expect_alloc_status(0, {"after the rebuild ", when});
    random_knobs();
    write_config();
  endtask

  // -------------------------------------------------------------------------

  // Everything at once: random tenants and regulators, traffic on every port, few frames,
  // memory errors, and with +FLIPS bias flips both ways
  task tier_all_random();
    int unsigned run_cycles;
    int unsigned promotions_least;
    int unsigned demotions_least;
    if (!$value$plusargs("CYCLES=%d", run_cycles)) run_cycles = 40000;
    if (!$value$plusargs("PROMOTIONS=%d", promotions_least)) promotions_least = 24;
    if (!$value$plusargs("DEMOTIONS=%d", demotions_least)) demotions_least = 12;
    set_up(40);
    run_traffic(run_cycles, 3000 + pick(3000));
    settle();
    $display(
        "tier_all_random: %0d promotions, %0d demotions, %0d flips to device, %0d to host, %0d pages in HBM",
        tb_log::seen("mig_promote_commit"), tb_log::seen("mig_demote_commit"),
        watch.flips_to_device, watch.flips_to_host, pages_in_hbm());

    // Tables, counters and faults at rest
    check_tables_at_rest("end of tier_all_random", 1);
    check_counters();
    expect_alloc_status(frames_out_of_use(), "end of tier_all_random");
    check_budget();
    match_faults();
    require_cover("mig_promote_commit", promotions_least);
    require_cover("mig_demote_commit", demotions_least);
    foreach (ALWAYS_REACHED[i]) require_cover(ALWAYS_REACHED[i]);
    if (flips) begin
      require_cover("all_flip_to_device");
      require_cover("all_flip_to_host");
    end

    // A reset and its rebuild clear what the errors left behind
    reset_and_rebuild("at the end");
    env.sweep(all_lines);
  endtask

  // Resets in the middle of a promotion, of a demotion and, with +FLIPS, of a flip, each
  // followed by the rebuild, an access in the first cycle, and further migrations
  task tier_reset_mid();
    string kinds[$] = '{"promotion", "demotion"};
    set_up(32);
    errors_on = 0;
    if (flips) kinds.push_back("flip");
    foreach (kinds[k]) begin
      int unsigned promoted_before;
      bit caught = 0;
      int unsigned waited = 0;
      run_traffic(4000, 2000);
      while (!caught && waited < 60000) begin
        cycle_t step_end = env.now + 10;
        if (kinds[k] == "flip") catch_flip(caught);
        else caught = mid_operation(kinds[k]);
        if (caught) break;
        if (waited % ALL_SERVICE_CYCLES == 0) begin
          if (waited % 3000 == 0) pick_hot_pages();
          service(0, 0);
        end
        if (env.now < step_end) env.cycles(step_end - env.now);
        waited += 10;
      end
      tb_log::check(caught, $sformatf("no %s in flight to reset in", kinds[k]));
      if (caught) tb_log::count({"all_reset_in_", kinds[k]});
      reset_and_rebuild({"in a ", kinds[k]});

      // Further migrations with exact data
      promoted_before = tb_log::seen("mig_promote_commit");
      run_traffic(8000, 2000);
      tb_log::check(tb_log::seen("mig_promote_commit") > promoted_before, $sformatf(
                    "no promotion after the reset in a %s", kinds[k]));
    end
    settle();
    check_tables_at_rest("end of tier_reset_mid", 0);
    check_counters();
    expect_alloc_status(0, "end of tier_reset_mid");
    match_faults();
    require_cover("all_reset_in_promotion");
    require_cover("all_reset_in_demotion");
    require_cover("all_rebuild_orphan_cleared");
    if (flips) require_cover("all_reset_in_flip");
  endtask

  // Whether a promotion or demotion is in flight, some way into its copy
  function bit mid_operation(string kind);
    if (kind == "promotion") begin
      foreach (watch.copy_start[page]) begin
        if (env.now > watch.copy_start[page] + 60 + pick(200)) return 1;
      end
      return 0;
    end

    // A DDR5 write of a page that the table still puts in HBM is a demotion's copy
    foreach (pages[k]) begin
      logic [31:0] entry = watch.remap_entry(pages[k]);
      cycle_t since = watch.changed_at.exists(pages[k]) ? watch.changed_at[pages[k]] : 0;
      if (!entry[REMAP_IN_HBM]) continue;
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        line_t line = page_line(pages[k], i);
        if (env.ctx.ddr.write_at.exists(
                line
            ) && env.ctx.ddr.write_at[line] > since &&
                env.now > env.ctx.ddr.write_at[line] + 20) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // Starts a flip of a page the host holds lines of, and says whether it is still busy a few
  // cycles later
  task catch_flip(output bit caught);
    logic [APB_DATA_W-1:0] status;
    longint unsigned page = page_of(env.host_set.pick_line());
    bit started;
    caught = 0;
    flip(page, !env.ctx.bias.device_biased(page), pick(NUM_TENANTS), started);
    if (!started) return;
    env.cycles(pick(40));
    env.apb.read(REG_FLIP_STATUS, status);
    caught = status[ALL_FLIP_BUSY];
  endtask
endclass
