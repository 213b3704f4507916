// Migrations that meet copy errors while host and device traffic runs on their pages

localparam int unsigned MIGERR_FRAMES = 64;
localparam int unsigned MIGERR_TRAFFIC_LINES = 16;
localparam int unsigned MIGERR_OP_LIMIT = 15000;
localparam int unsigned MIGERR_BUCKET_REFILL = 16384;

// Tables as the tier watch sees them, plus planned copy errors armed as each promotion takes its
// frame and the checks at each commit
class tb_migerr_watch extends tb_tier_watch;
  tb_sparse_mem ddr;

  // Lines of each page that no lane touches while its copy may run
  bit quiet_lines[line_t];

  // Per page and take (counted from 0): share in percent of quiet lines whose copy read fails,
  // and of all lines whose copy write fails
  int unsigned read_share[longint unsigned];
  int unsigned write_share[longint unsigned];
  int unsigned takes[longint unsigned];

  // Promotions from their frame take until they end
  cycle_t take_at[longint unsigned];
  longint unsigned take_frame[longint unsigned];

  // The page each frame was last given to, and the last remap change of each page
  longint unsigned frame_page[longint unsigned];
  cycle_t last_change[longint unsigned];

  int unsigned commits_checked;

  function new(tb_sparse_mem hbm, tb_sparse_mem ddr);
    super.new(hbm);
    this.ddr = ddr;
  endfunction

  function longint unsigned frame_line(longint unsigned frame, int unsigned index);
    return (frame << LINE_IN_PAGE_W) + index;
  endfunction

  function longint unsigned plan_key(longint unsigned page, int unsigned take);
    return (page << 4) | (take & 15);
  endfunction

  function void plan(longint unsigned page, int unsigned take, int unsigned read_percent,
                     int unsigned write_percent);
    if (read_percent != 0) read_share[plan_key(page, take)] = read_percent;
    if (write_percent != 0) write_share[plan_key(page, take)] = write_percent;
  endfunction

  // Planned errors that no copy has reached yet are dropped
  function void disarm(longint unsigned page);
    for (int i = 0; i < LINES_PER_PAGE; i++) ddr.fail_next_read.delete(page * LINES_PER_PAGE + i);
    for (int i = 0; i < LINES_PER_PAGE; i++) ddr.fail_next_write.delete(page * LINES_PER_PAGE + i);
    foreach (frame_page[frame]) begin
      if (frame_page[frame] != page) continue;
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        hbm.fail_next_read.delete(frame_line(frame, i));
        hbm.fail_next_write.delete(frame_line(frame, i));
      end
    end
  endfunction

  // A share of the lines, and at least one when the share is not zero
  function void choose_lines(longint unsigned page, int unsigned share, bit quiet_only,
                             ref int unsigned chosen[$]);
    int unsigned candidates[$];
    chosen.delete();
    if (share == 0) return;
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      if (quiet_only && !quiet_lines.exists(line_t'(page * LINES_PER_PAGE + i))) continue;
      candidates.push_back(i);
      if (chance(share)) chosen.push_back(i);
    end
    if (chosen.size() == 0 && candidates.size() > 0) begin
      chosen.push_back(candidates[pick(candidates.size())]);
    end
  endfunction

  function void arm_promotion(longint unsigned page, longint unsigned frame);
    int unsigned take = takes.exists(page) ? takes[page] : 0;
    int unsigned lines[$];
    takes[page] = take + 1;
    disarm(page);
    frame_page[frame] = page;
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      hbm.watched[frame_line(frame, i)] = 1;
      ddr.write_over_read_ok[page * LINES_PER_PAGE + i] = 1;
    end
    if (read_share.exists(plan_key(page, take))) begin
      choose_lines(page, read_share[plan_key(page, take)], 1, lines);
      foreach (lines[i]) ddr.fail_next_read[page * LINES_PER_PAGE + lines[i]] = 1;
      if (lines.size() > 0) begin
        $display("migerr %0d: copy reads of %0d lines of page %h fail, first line %0d", tb_log::now,
                 lines.size(), page, lines[0]);
      end
    end
    if (write_share.exists(plan_key(page, take))) begin
      choose_lines(page, write_share[plan_key(page, take)], 0, lines);
      foreach (lines[i]) hbm.fail_next_write[frame_line(frame, lines[i])] = 1;
      if (lines.size() > 0) begin
        $display("migerr %0d: copy writes of %0d lines of page %h to frame %h fail, first line %0d",
                 tb_log::now, lines.size(), page, frame, lines[0]);
      end
    end
  endfunction

  // Planned errors of a demotion: copy reads of quiet frame lines and copy writes of DDR5 lines.
  // Lanes never read a quiet line and never write DDR5 for a page in HBM, so only the copy
  // meets them.
  function void arm_demotion(longint unsigned page, int unsigned read_percent,
                             int unsigned write_percent);
    logic [31:0] entry = remap_entry(page);
    longint unsigned frame = entry[FRAME_W-1:0];
    int unsigned lines[$];
    if (!entry[REMAP_IN_HBM]) return;
    disarm(page);
    frame_page[frame] = page;
    for (int i = 0; i < LINES_PER_PAGE; i++) hbm.write_over_read_ok[frame_line(frame, i)] = 1;
    choose_lines(page, read_percent, 1, lines);
    foreach (lines[i]) hbm.fail_next_read[frame_line(frame, lines[i])] = 1;
    if (lines.size() > 0) begin
      $display("migerr %0d: demotion copy reads of %0d lines of page %h from frame %h fail", tb_log::now,
               lines.size(), page, frame);
    end
    choose_lines(page, write_percent, 0, lines);
    foreach (lines[i]) ddr.fail_next_write[page * LINES_PER_PAGE + lines[i]] = 1;
    if (lines.size() > 0) begin
      $display("migerr %0d: demotion copy writes of %0d lines of page %h fail", tb_log::now, lines.size(),
               page);
    end
  endfunction

  // The page a failed planned access belongs to
  function bit hit_page(tb_mem_failure_t hit, bit is_hbm, output longint unsigned page);
    page = 0;
    if (!is_hbm) begin
      page = hit.line / LINES_PER_PAGE;
      return 1;
    end
    if (!frame_page.exists(hit.line >> LINE_IN_PAGE_W)) return 0;
    page = frame_page[hit.line>>LINE_IN_PAGE_W];
    return 1;
  endfunction

  // Last planned failure of the page's copies after a cycle, or 0
  function cycle_t last_hit(longint unsigned page, cycle_t since);
    cycle_t last = 0;
    longint unsigned hit_on;
    foreach (ddr.planned_hits[i]) begin
      if (hit_page(ddr.planned_hits[i], 0, hit_on) && hit_on == page
          && ddr.planned_hits[i].at > since && ddr.planned_hits[i].at > last) begin
        last = ddr.planned_hits[i].at;
      end
    end
    foreach (hbm.planned_hits[i]) begin
      if (hit_page(hbm.planned_hits[i], 1, hit_on) && hit_on == page
          && hbm.planned_hits[i].at > since && hbm.planned_hits[i].at > last) begin
        last = hbm.planned_hits[i].at;
      end
    end
    return last;
  endfunction

  virtual function void frame_changed(longint unsigned frame, logic [31:0] old_entry,
                                      logic [31:0] new_entry, cycle_t now);
    super.frame_changed(frame, old_entry, new_entry, now);
    if (new_entry[FRAME_VALID]) begin
      longint unsigned page = new_entry[PAGE_W-1:0];
      logic [31:0] remap = remap_entry(page);
      if (!remap[REMAP_IN_HBM]) begin
        take_at[page] = now;
        take_frame[page] = frame;
        arm_promotion(page, frame);
      end
    end
  endfunction

  // A commit needs every line copied with OKAY by this operation, and no failed copy access of
  // the operation before it
  virtual function void remap_changed(longint unsigned page, logic [31:0] old_entry,
                                      logic [31:0] new_entry, cycle_t now);
    string text = $sformatf("remap entry of page %h %h -> %h", page, old_entry, new_entry);
    super.remap_changed(page, old_entry, new_entry, now);
    if (!old_entry[REMAP_IN_HBM] && new_entry[REMAP_IN_HBM]) begin
      longint unsigned frame = new_entry[FRAME_W-1:0];
      if (!take_at.exists(page) || take_frame[page] != frame) begin
        tb_log::error($sformatf("%s: no frame take of frame %h seen for the page", text, frame));
      end else begin
        cycle_t hit = last_hit(page, take_at[page]);
        tb_log::check(hit == 0, $sformatf(
                      "%s: committed although a copy access of the promotion failed at %0d",
                      text, hit));
        for (int i = 0; i < LINES_PER_PAGE; i++) begin
          longint unsigned line = frame_line(frame, i);
          tb_log::check(hbm.last_ok_write.exists(line) && hbm.last_ok_write[line] > take_at[page],
                        $sformatf("%s: line %0d was never written to the frame with OKAY", text,
                                  i));
        end
        commits_checked++;
      end
      take_at.delete(page);
      take_frame.delete(page);
    end
    if (old_entry[REMAP_IN_HBM] && !new_entry[REMAP_IN_HBM]) begin
      cycle_t since = last_change.exists(page) ? last_change[page] : 0;
      cycle_t hit = last_hit(page, since);
      if (hit > since) since = hit;
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        longint unsigned line = page * LINES_PER_PAGE + i;
        tb_log::check(ddr.last_ok_write.exists(line) && ddr.last_ok_write[line] > since, $sformatf(
                      "%s: line %0d not written to DDR5 with OKAY since %0d", text, i, since));
      end
      commits_checked++;
    end
    last_change[page] = now;
  endfunction
endclass

class tb_migerr_tests extends tb_iso2_tests;
  tb_migerr_watch errors;
  tb_timed_fault_t migerr_faults[$];

  // Tenant expected in a COPY_ERR of each page
  int unsigned page_tenant[longint unsigned];

  function new(tb_env env);
    super.new(env);
  endfunction

  task run_other(string name);
    case (name)
      "migerr_promote": migerr_promote();
      "migerr_demote": migerr_demote();
      "migerr_requeue": migerr_requeue();
      "migerr_dirty_evict": migerr_dirty_evict();
      default: super.run_other(name);
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Helpers

  function void install_errors();
    errors = new(env.ctx.hbm, env.ctx.ddr);
    errors.trace = env.ctx.tiers.trace;
    errors.corrupt_frame_write = env.ctx.tiers.corrupt_frame_write;
    errors.bias = env.ctx.bias;
    env.ctx.tiers = errors;
    foreach (env.hbm[p]) env.hbm[p].watch = errors;
  endfunction

  // Traffic lines get random device and host work, and the rest of the page stays quiet
  function void split_page(longint unsigned page, int unsigned count, ref line_t busy[$]);
    bit taken[int];
    busy.delete();
    while (taken.size() < count) taken[pick(LINES_PER_PAGE)] = 1;
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      if (taken.exists(i)) busy.push_back(page_line(page, i));
      else errors.quiet_lines[page_line(page, i)] = 1;
    end
  endfunction

  // Single-line device bursts of one tenant, so that no beat strays onto a quiet line
  function void traffic_setup(int unsigned tenant);
    foreach (env.dev[p]) begin
      env.dev[p].single_lines = 1;
      env.dev[p].random_tenant = 0;
      env.dev[p].tenant = tenant;
      env.dev[p].valid_percent = 70 + pick(31);
      env.dev[p].rready_percent = 70 + pick(31);
      env.dev[p].bready_percent = 70 + pick(31);
    end
  endfunction

  function void traffic_on(line_t lines[$]);
    env.dev_set.lines = lines;
    env.host_set.lines = lines;
    env.random_traffic(1);
  endfunction

  task collect_faults();
    tb_fault_t faults[$];
    env.read_faults(faults, FAULT_DEPTH + 1, 0);
    foreach (faults[i]) begin
      tb_timed_fault_t fault;
      fault.at = env.now;
      fault.kind = faults[i].kind;
      fault.source = faults[i].source;
      fault.tenant = faults[i].tenant;
      fault.line = faults[i].line;
      migerr_faults.push_back(fault);
    end
  endtask

  function int unsigned copy_errors_of(longint unsigned page, cycle_t since = 0);
    int unsigned count = 0;
    foreach (migerr_faults[i]) begin
      if (migerr_faults[i].kind == FLT_COPY_ERR && migerr_faults[i].line == page_line(page, 0)
          && migerr_faults[i].at >= since) begin
        count++;
      end
    end
    return count;
  endfunction

  function int unsigned hits_of(longint unsigned page, cycle_t since = 0);
    int unsigned count = 0;
    longint unsigned hit_on;
    foreach (env.ctx.ddr.planned_hits[i]) begin
      if (errors.hit_page(env.ctx.ddr.planned_hits[i], 0, hit_on) && hit_on == page
          && env.ctx.ddr.planned_hits[i].at >= since) begin
        count++;
      end
    end
    foreach (env.ctx.hbm.planned_hits[i]) begin
      if (errors.hit_page(env.ctx.hbm.planned_hits[i], 1, hit_on) && hit_on == page
          && env.ctx.hbm.planned_hits[i].at >= since) begin
        count++;
      end
    end
    return count;
  endfunction

  // Waits until the page's remap entry changes after a cycle or a COPY_ERR of the page arrives
  // With flushes set, the page is flushed again and again meanwhile, so that lane reads miss and
  // dirty lines go back while the copy runs
  task wait_op_end(longint unsigned page, cycle_t since, int unsigned limit, output bit committed,
                   output bit aborted, input bit flushes = 0);
    int unsigned waited = 0;
    int unsigned errors_before = copy_errors_of(page);
    logic [31:0] entry;
    committed = 0;
    aborted = 0;
    while (waited < limit) begin
      cycle_t start = env.now;
      if (flushes) begin
        env.flush(page_line(page, 0), page_line(page, LINES_PER_PAGE - 1), 0);
        tb_log::count("migerr_flush_in_copy");
      end else begin
        env.cycles(50);
      end
      waited += env.now - start;
      collect_faults();
      if (env.ctx.tiers.remap_change_at(page, since, entry) != NEVER) committed = 1;
      if (copy_errors_of(page) > errors_before) aborted = 1;
      if (committed || aborted) return;
    end
  endtask

  // Every fault is a COPY_ERR of a page whose copy met a planned error, with its tenant, and
  // every page whose copy met one logged at least one and at most one per failed access
  function void judge_copy_faults(longint unsigned pages[$], string when);
    foreach (migerr_faults[i]) begin
      tb_timed_fault_t fault = migerr_faults[i];
      longint unsigned page = page_of(fault.line);
      bit known = 0;
      foreach (pages[k]) if (pages[k] == page) known = 1;
      tb_log::check(fault.kind == FLT_COPY_ERR && fault.source == FSRC_MIG && known
                    && fault.line == page_line(page, 0) && hits_of(page) > 0, $sformatf(
                    "%s: fault %s source %0d tenant %0d line %h at %0d, want only COPY_ERR of pages whose copy failed",
                    when, fault.kind.name(), fault.source, fault.tenant, fault.line, fault.at));
      if (page_tenant.exists(page)) begin
        tb_log::check(fault.tenant == page_tenant[page], $sformatf(
                      "%s: COPY_ERR of page %h names tenant %0d, want %0d", when, page,
                      fault.tenant, page_tenant[page]));
      end
    end
    foreach (pages[k]) begin
      int unsigned hits = hits_of(pages[k]);
      int unsigned logged = copy_errors_of(pages[k]);
      tb_log::check(hits == 0 ? logged == 0 : logged >= 1 && logged <= hits, $sformatf(
                    "%s: page %h had %0d failed copy accesses and %0d COPY_ERR faults", when,
                    pages[k], hits, logged));
    end
  endfunction

  // After an aborted promotion the frame is freed, and nothing reaches it until it is taken again
  function void check_frame_released(longint unsigned frame, cycle_t take, string when);
    cycle_t free_at = env.ctx.tiers.frame_free_at(frame, take);
    cycle_t again = NEVER;
    tb_log::check(free_at != NEVER, $sformatf("%s: frame %h never freed after the abort", when,
                                              frame));
    if (free_at == NEVER) return;
    foreach (env.ctx.tiers.frame_events[i]) begin
      if (env.ctx.tiers.frame_events[i].frame == frame && env.ctx.tiers.frame_events[i].at > free_at
          && env.ctx.tiers.frame_events[i].new_entry[FRAME_VALID] && again == NEVER) begin
        again = env.ctx.tiers.frame_events[i].at;
      end
    end
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      longint unsigned line = (frame << LINE_IN_PAGE_W) + i;
      int unsigned late = env.ctx.hbm.count_between(0, line, free_at, again)
          + env.ctx.hbm.count_between(1, line, free_at, again);
      tb_log::check(late == 0, $sformatf(
                    "%s: frame %h line %0d accessed %0d times after the frame was freed at %0d",
                    when, frame, i, late, free_at));
    end
  endfunction

  // Host read of every line of the page: held lines are given back first
  task host_read_page(longint unsigned page);
    tb_host_req reqs[$];
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      line_t line = page_line(page, i);
      tb_host_state_e state = env.host.state_of(line);
      if (state == HOST_M) reqs.push_back(env.host.request(HREQ_DIRTYEVICT, line, 0, '0, '0, 0));
      else if (state != HOST_I) env.host.drop(line);
    end
    foreach (reqs[i]) env.wait_req(reqs[i]);
    reqs.delete();
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      reqs.push_back(env.host.request(HREQ_RDSHARED, page_line(page, i), 0, '0, '0, 0));
    end
    foreach (reqs[i]) begin
      env.wait_req(reqs[i]);
      tb_log::check(!reqs[i].got_err, $sformatf("host read of line %h answered GO_ERR",
                                                reqs[i].line));
    end
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      line_t line = page_line(page, i);
      if (env.host.state_of(line) != HOST_S) continue;
      env.host.load(line, env.now);
      env.host.drop(line);
    end
  endtask

  // Every line from both sides through the block, then the page's home against the model
  task check_page_both_sides(longint unsigned page, int unsigned tenant);
    line_t lines[$];
    page_lines(page, 0, LINES_PER_PAGE, lines);
    env.sweep(lines, tenant);
    host_read_page(page);
    check_page_home(page);
    read_page_back(page, tenant);
  endtask

  // -------------------------------------------------------------------------

  // Promotions whose copy reads from DDR5 or copy writes to the frame fail in part
  task migerr_promote();
    int unsigned tenant = 4;
    longint unsigned pages[$];
    int unsigned aborts = 0;
    int unsigned commits = 0;
    install_errors();
    env.start_tiered(RESET_FRAME_FIRST, TEST_FRAMES);
    traffic_setup(tenant);

    // Host requests carry random tenants, and a crossing by a tenant with a threshold of zero
    // would use up the page's crossing, so every tenant may queue the candidate
    env.set_all_tenants(TREG_HOT_THRESHOLD, 16);
    env.set_all_tenants(TREG_FRAME_QUOTA, 16);
    env.apb.write(REG_EPOCH_CYCLES, 0);
    env.apb.write(REG_TIER_CTRL, 0);
    for (int round = 0; round < 3; round++) begin
      longint unsigned page = fresh_page();
      line_t busy[$];
      line_t quiet[$];
      cycle_t since = env.now;
      cycle_t take = NEVER;
      longint unsigned frame;
      bit committed;
      bit aborted;
      logic [31:0] entry;
      int unsigned kind = round < 2 ? round : 2 + pick(2);
      int unsigned owner;
      pages.push_back(page);
      preload_page(page);
      watch_page(page);
      split_page(page, MIGERR_TRAFFIC_LINES, busy);
      foreach (errors.quiet_lines[line]) if (page_of(line) == page) quiet.push_back(line);

      // Kind 0 fails copy reads, 1 copy writes, 2 both at a small share, 3 none
      errors.plan(page, 0, kind == 0 ? 10 : (kind == 2 ? 3 : 0), kind == 1 ? 8 : (kind == 2 ? 3 : 0));
      $display("migerr_promote round %0d: page %h kind %0d", round, page, kind);

      // Before: traffic with promotion off, then a candidate from fills of quiet lines
      traffic_on(busy);
      env.cycles(800 + pick(800));
      env.drain();
      begin
        line_t first[$];
        for (int i = 0; i < 16; i++) first.push_back(quiet[i]);
        env.sweep(first, tenant);
      end

      // During: the copy runs beside traffic
      traffic_on(busy);
      env.apb.write(REG_TIER_CTRL, TIER_PROMOTE);
      env.wait_frame_take(page, since, 5000, take, frame);
      if (take == NEVER) begin
        tb_log::error($sformatf("round %0d: page %h never got a frame", round, page));
        env.drain();
        env.apb.write(REG_TIER_CTRL, 0);
        continue;
      end
      entry = env.ctx.tiers.frame_entry(frame);
      owner = entry[29:26];
      page_tenant[page] = owner;
      wait_op_end(page, take, MIGERR_OP_LIMIT, committed, aborted, 1);
      tb_log::check(committed || aborted, $sformatf(
                    "round %0d: promotion of page %h neither committed nor aborted in %0d cycles",
                    round, page, MIGERR_OP_LIMIT));

      // After: more traffic, then everything at rest
      env.cycles(600 + pick(600));
      env.drain();
      env.apb.write(REG_TIER_CTRL, 0);
      env.wait_memory_quiet(500);
      collect_faults();
      errors.disarm(page);
      entry = env.ctx.tiers.remap_entry(page);
      if (hits_of(page, take) > 0) begin
        tb_log::check(!entry[REMAP_IN_HBM], $sformatf(
                      "round %0d: page %h in HBM (entry %h) after a failed copy", round, page,
                      entry));
        check_frame_released(frame, take, $sformatf("round %0d", round));
        aborts++;
        if (kind == 0) tb_log::count("migerr_promote_abort_read");
        if (kind == 1) tb_log::count("migerr_promote_abort_write");
      end else begin
        tb_log::check(entry == remap_word(owner, 0, 1, frame), $sformatf(
                      "round %0d: page %h remap entry %h after a clean copy into frame %h of tenant %0d",
                      round, page, entry, frame, owner));
        commits++;
        tb_log::count("migerr_promote_commit");
      end
      check_page_both_sides(page, owner);
      collect_faults();
    end
    $display("migerr_promote: %0d aborted, %0d committed, %0d commits checked", aborts, commits,
             errors.commits_checked);
    judge_copy_faults(pages, "migerr_promote");
    require_cover("migerr_promote_abort_read");
    require_cover("migerr_promote_abort_write");
    env.ctx.tiers.check_at_rest("end of migerr_promote");
    check_migration_counters();
  endtask

  // Demotions chosen by the CLOCK hand whose copy reads from the frame or writes to DDR5 fail
  task migerr_demote();
    int unsigned tenant = 7;
    int unsigned frames = 16;
    longint unsigned pages[$];
    line_t busy[$][$];
    int unsigned demoted = 0;
    install_errors();

    // Three pages placed in HBM by software before the reset
    for (int k = 0; k < 3; k++) begin
      longint unsigned page = fresh_page();
      line_t lines[$];
      preload_page(page);
      env.ctx.tiers.place_page(page, RESET_FRAME_FIRST + 2 * k + 1, tenant, 0, env.ctx.ddr);
      errors.frame_page[RESET_FRAME_FIRST+2*k+1] = page;
      errors.last_change[page] = 0;
      pages.push_back(page);
      page_tenant[page] = tenant;
      watch_page(page);
      watch_frame(RESET_FRAME_FIRST + 2 * k + 1);
      split_page(page, MIGERR_TRAFFIC_LINES, lines);
      busy.push_back(lines);
    end
    env.start_tiered(RESET_FRAME_FIRST, frames);
    expect_free_frames(frames - 3, "after the rebuild with three pages placed");
    traffic_setup(tenant);
    env.set_all_tenants(TREG_HOT_THRESHOLD, 0);
    env.set_all_tenants(TREG_FRAME_QUOTA, 16);
    env.apb.write(REG_EPOCH_CYCLES, 0);
    env.apb.write(REG_TIER_CTRL, 0);

    // Errors on every page still in HBM; the hand picks which one goes
    for (int round = 0; round < 2; round++) begin
      line_t lines[$];
      longint unsigned left[$];
      longint unsigned gone = 0;
      bit found = 0;
      int unsigned waited = 0;
      cycle_t since = env.now;
      int unsigned kind = round;
      foreach (pages[k]) begin
        logic [31:0] entry = env.ctx.tiers.remap_entry(pages[k]);
        if (!entry[REMAP_IN_HBM]) continue;
        left.push_back(pages[k]);
        foreach (busy[k][i]) lines.push_back(busy[k][i]);
        errors.arm_demotion(pages[k], kind == 0 ? 12 : 3, kind == 0 ? 0 : 8);
      end
      if (left.size() == 0) break;
      $display("migerr_demote round %0d: %0d pages in HBM, kind %0d", round, left.size(), kind);
      traffic_on(lines);
      env.cycles(500 + pick(500));
      env.drain();

      // One demotion, retried by the hand after each abort until it commits. Lane accesses make a
      // frame hot and the hand passes hot frames, so traffic runs only while a copy does.
      env.apb.write(REG_FREE_WATERMARK, frames - left.size() + 1);
      env.apb.write(REG_TIER_CTRL, TIER_DEMOTE);
      begin
        cycle_t quiet_since = env.now;
        int unsigned logged = 0;
        bit copying = 0;
        longint unsigned copy_page = 0;
        int unsigned polls = 0;
        while (!found && waited < 3 * MIGERR_OP_LIMIT) begin
          int unsigned now_logged = 0;
          env.cycles(10);
          waited += 10;
          foreach (left[k]) begin
            logic [31:0] entry;
            if (env.ctx.tiers.remap_change_at(left[k], since, entry) != NEVER) begin
              found = 1;
              gone = left[k];
            end
            for (int i = 0; i < LINES_PER_PAGE && !copying; i++) begin
              line_t line = page_line(left[k], i);
              if (env.ctx.ddr.write_at.exists(line) && env.ctx.ddr.write_at[line] > quiet_since) begin
                copying = 1;
                copy_page = left[k];
                traffic_on(lines);
                tb_log::count("migerr_demote_traffic_in_copy");
              end
            end
          end
          polls++;
          if (polls % 20 != 0) continue;
          if (copying && !found) begin
            cycle_t start = env.now;
            env.flush(page_line(copy_page, 0), page_line(copy_page, LINES_PER_PAGE - 1), 0);
            waited += env.now - start;
            tb_log::count("migerr_flush_in_copy");
          end
          collect_faults();
          foreach (left[k]) now_logged += copy_errors_of(left[k], since);
          if (now_logged != logged) begin
            logged = now_logged;
            copying = 0;
            env.random_traffic(0);
            quiet_since = env.now;
          end
        end
      end
      tb_log::check(found, $sformatf("round %0d: no page demoted in %0d cycles", round, waited));
      env.apb.write(REG_TIER_CTRL, 0);
      env.cycles(400 + pick(400));
      env.drain();
      env.wait_memory_quiet(500);
      collect_faults();
      foreach (left[k]) errors.disarm(left[k]);
      if (found) begin
        demoted++;
        foreach (env.ctx.hbm.planned_hits[h]) begin
          longint unsigned hit_on;
          if (env.ctx.hbm.planned_hits[h].at >= since
              && errors.hit_page(env.ctx.hbm.planned_hits[h], 1, hit_on) && hit_on == gone) begin
            tb_log::count("migerr_demote_abort_read");
          end
        end
        foreach (env.ctx.ddr.planned_hits[h]) begin
          if (env.ctx.ddr.planned_hits[h].at >= since
              && page_of(line_t'(env.ctx.ddr.planned_hits[h].line)) == gone) begin
            tb_log::count("migerr_demote_abort_write");
          end
        end
        tb_log::count("migerr_demote_commit");
        check_page_both_sides(gone, tenant);
      end
      foreach (left[k]) begin
        line_t all[$];
        if (left[k] == gone) continue;
        page_lines(left[k], 0, LINES_PER_PAGE, all);
        env.sweep(all, tenant);
        check_page_home(left[k]);
      end
      collect_faults();
    end
    $display("migerr_demote: %0d demotions, %0d commits checked", demoted, errors.commits_checked);
    judge_copy_faults(pages, "migerr_demote");
    require_cover("migerr_demote_abort_read");
    require_cover("migerr_demote_abort_write");
    env.ctx.tiers.check_at_rest("end of migerr_demote");
    check_migration_counters();
  endtask

  // A promotion aborted by a copy error, a second candidate of the page started as soon as its
  // bucket is refilled, and a demotion of the page chosen while a third candidate waits
  task migerr_requeue();
    int unsigned first = 3;
    int unsigned second = 9;
    int unsigned traffic_tenant = 12;
    longint unsigned page;
    longint unsigned spare;
    line_t busy[$];
    cycle_t flip_at;
    cycle_t since;
    cycle_t take_a;
    cycle_t take_b;
    cycle_t commit_b;
    cycle_t demote_at = NEVER;
    cycle_t demote_commit;
    cycle_t again_at;
    longint unsigned frame_a;
    longint unsigned frame_b;
    logic [31:0] entry;
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] dropped_before;
    logic [APB_DATA_W-1:0] dropped_after;
    bit committed;
    bit aborted;
    bit refill_early = !$test$plusargs("REFILL_AFTER");
    int unsigned waited;
    install_errors();
    env.start_tiered(RESET_FRAME_FIRST, MIGERR_FRAMES);
    directed_mode();
    env.set_all_tenants(TREG_HOT_THRESHOLD, 0);
    env.set_all_tenants(TREG_FRAME_QUOTA, 16);
    env.set_tenant(first, TREG_HOT_THRESHOLD, 8);
    env.set_tenant(second, TREG_HOT_THRESHOLD, 8);
    env.set_tenant(first, TREG_MIG_RATE, 1);
    env.set_tenant(first, TREG_MIG_DEPTH, 64);
    env.set_tenant(second, TREG_MIG_RATE, 1);
    env.set_tenant(second, TREG_MIG_DEPTH, 64);
    env.apb.write(REG_EPOCH_CYCLES, 0);
    env.apb.write(REG_TIER_CTRL, 0);
    page = fresh_page();
    spare = fresh_page();
    page_tenant[page] = first;
    preload_page(page);
    watch_page(page);
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      if (i < 34) busy.push_back(page_line(page, i));
      else errors.quiet_lines[page_line(page, i)] = 1;
    end
    errors.plan(page, 0, 5, 0);
    if (refill_early) begin
      $display("migerr_requeue: page %h, third candidate refilled during the demotion", page);
    end else begin
      $display("migerr_requeue: page %h, third candidate refilled after the demotion", page);
    end

    // Three candidates of the page, with the counter halved below the threshold between them
    touch(page, 0, 10, first);
    env.apb.write(REG_EPOCH_CYCLES, 1);
    env.cycles(8 * 2048 + 1000);
    env.apb.write(REG_EPOCH_CYCLES, 0);
    touch(page, 10, 12, first);
    env.apb.write(REG_EPOCH_CYCLES, 1);
    env.cycles(8 * 2048 + 1000);
    env.apb.write(REG_EPOCH_CYCLES, 0);
    touch(page, 22, 12, second);
    env.cycles(200);
    env.apb.read(REG_DROPPED_CANDIDATES, dropped_before);

    // A flip that finds the bias already set still takes 64 tokens from the second tenant
    env.apb.write(REG_FLIP_PAGE, 32'(spare));
    env.apb.write(REG_FLIP_CMD, 32'h1 | (32'(second) << 4));
    flip_at = env.now;
    waited = 0;
    do begin
      env.cycles(20);
      waited += 20;
      env.apb.read(REG_FLIP_STATUS, status);
    end while (status[ALL_FLIP_BUSY] && waited < 5000);
    tb_log::check(!status[ALL_FLIP_BUSY] && status[ALL_FLIP_DONE], $sformatf(
                  "flip of page %h charged to tenant %0d: FLIP_STATUS %h", spare, second, status));

    // The first candidate starts and meets a copy read error
    traffic_setup(traffic_tenant);
    directed_mode();
    traffic_on(busy);
    since = env.now;
    env.apb.write(REG_TIER_CTRL, TIER_PROMOTE);
    env.wait_frame_take(page, since, 5000, take_a, frame_a);
    if (take_a == NEVER) begin
      tb_log::error($sformatf("page %h never got a frame", page));
      env.drain();
      return;
    end
    wait_op_end(page, take_a, MIGERR_OP_LIMIT, committed, aborted);
    tb_log::check(aborted && !committed, $sformatf(
                  "first promotion of page %h: aborted %0d committed %0d, want an abort", page,
                  aborted, committed));

    // Once the aborted frame is back, a refilled bucket lets the second candidate start at once
    waited = 0;
    while (env.ctx.tiers.frame_free_at(frame_a, take_a) == NEVER && waited < 5000) begin
      env.cycles(1);
      waited++;
    end
    env.set_tenant(first, TREG_MIG_RATE, 1);
    env.wait_frame_take(page, take_a + 1, 5000, take_b, frame_b);
    tb_log::check(take_b != NEVER, $sformatf(
                  "second candidate of page %h took no frame after its bucket was refilled", page));
    if (take_b == NEVER) begin
      env.drain();
      return;
    end
    env.wait_remap_change(page, take_b, MIGERR_OP_LIMIT, commit_b, entry);
    tb_log::check(commit_b != NEVER && entry == remap_word(first, 0, 1, frame_b), $sformatf(
                  "second promotion of page %h: commit at %0d with entry %h", page, commit_b,
                  entry));
    if (commit_b == NEVER) begin
      env.drain();
      return;
    end
    tb_log::count("migerr_promote_after_abort");

    // Host requests reach the frame and keep it hot for the hand, and their random tenants could
    // queue another candidate of the page once the third is dropped, so only device traffic goes
    // on from here
    env.host.enabled = 0;
    waited = 0;
    while (!env.host.idle() && waited < 5000) begin
      env.cycles(1);
      waited++;
    end

    // The hand demotes the page while the third candidate still waits for tokens
    env.apb.write(REG_FREE_WATERMARK, MIGERR_FRAMES + 1);
    env.set_tenant(first, TREG_MIG_RATE, 1);
    env.apb.write(REG_TIER_CTRL, TIER_PROMOTE | TIER_DEMOTE);
    waited = 0;
    while (demote_at == NEVER && waited < MIGERR_OP_LIMIT) begin
      env.cycles(10);
      waited += 10;
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        line_t line = page_line(page, i);
        if (env.ctx.ddr.write_at.exists(line) && env.ctx.ddr.write_at[line] > commit_b) begin
          demote_at = env.ctx.ddr.write_at[line];
        end
      end
    end
    tb_log::check(demote_at != NEVER, $sformatf("page %h not demoted in %0d cycles", page, waited));

    if (demote_at != NEVER && demote_at < flip_at + MIGERR_BUCKET_REFILL) begin
      tb_log::count("migerr_demote_with_queued_promotion");
    end
    if (refill_early) env.set_tenant(second, TREG_MIG_RATE, 1);
    env.wait_remap_change(page, commit_b + 1, MIGERR_OP_LIMIT, demote_commit, entry);
    tb_log::check(demote_commit != NEVER && !entry[REMAP_IN_HBM], $sformatf(
                  "demotion of page %h: commit at %0d with entry %h", page, demote_commit, entry));
    if (!refill_early) begin
      // The demotion holds the page until the write that clears the frame's entry after the
      // commit is answered, which takes at most 200 cycles in the memory model
      waited = 0;
      while (env.ctx.tiers.frame_free_at(frame_b, commit_b) == NEVER && waited < 5000) begin
        env.cycles(1);
        waited++;
      end
      env.cycles(300);
      env.set_tenant(second, TREG_MIG_RATE, 1);
    end

    // The third candidate either promotes the page again or is dropped and counted
    env.cycles(3000);
    env.drain();
    env.apb.write(REG_TIER_CTRL, 0);
    env.wait_memory_quiet(500);
    env.apb.read(REG_DROPPED_CANDIDATES, dropped_after);
    again_at = demote_commit == NEVER ? NEVER :
        env.ctx.tiers.remap_change_at(page, demote_commit + 1, entry);
    $display("migerr_requeue: take %0d, second take %0d commit %0d, demotion %0d commit %0d, again %0d, dropped %0d",
             take_a, take_b, commit_b, demote_at, demote_commit, again_at,
             dropped_after - dropped_before);
    tb_log::check((dropped_after - dropped_before) + (again_at != NEVER ? 1 : 0) == 1, $sformatf(
                  "third candidate of page %h: dropped %0d, promoted again %0d", page,
                  dropped_after - dropped_before, again_at != NEVER));
    if (again_at != NEVER) begin
      tb_log::check(entry == remap_word(second, 0, 1, entry[FRAME_W-1:0]), $sformatf(
                    "third promotion of page %h: entry %h, want tenant %0d", page, entry, second));
      tb_log::count("migerr_promote_after_demotion");
    end
    collect_faults();
    errors.disarm(page);
    check_frame_released(frame_a, take_a, "aborted first promotion");
    env.set_tenant(first, TREG_HOT_THRESHOLD, 0);
    env.set_tenant(second, TREG_HOT_THRESHOLD, 0);
    check_page_both_sides(page, traffic_tenant);
    collect_faults();
    begin
      longint unsigned judged[$];
      judged.push_back(page);
      judge_copy_faults(judged, "migerr_requeue");
    end
    require_cover("migerr_promote_after_abort");
    require_cover("migerr_demote_with_queued_promotion");
    env.ctx.tiers.check_at_rest("end of migerr_requeue");
    check_migration_counters();
  endtask

  // Host dirty write-backs of lines whose copy read fails, sent as the copy starts
  task migerr_dirty_evict();
    int unsigned tenant = 2;
    longint unsigned pages[$];
    int unsigned near = 0;
    install_errors();
    env.start_tiered(RESET_FRAME_FIRST, TEST_FRAMES);
    directed_mode();

    // The host's fills come first, as tenant 0, so every tenant gets the threshold
    env.set_all_tenants(TREG_HOT_THRESHOLD, 24);
    env.set_all_tenants(TREG_FRAME_QUOTA, 16);
    env.apb.write(REG_EPOCH_CYCLES, 0);
    env.apb.write(REG_TIER_CTRL, TIER_PROMOTE);
    for (int round = 0; round < 4; round++) begin
      longint unsigned page = fresh_page();
      longint unsigned frame;
      cycle_t take;
      bit committed;
      bit aborted;
      logic [31:0] entry;
      tb_host_req evicts[$];
      line_t owned[$];
      pages.push_back(page);
      preload_page(page);
      watch_page(page);

      // The host owns eight lines dirty, and only those fail their copy read
      page_lines(page, 40, 8, owned);
      foreach (owned[i]) begin
        host_take(owned[i], HREQ_RDOWN);
        env.host.store(owned[i], random_line(), chance(50) ? '1 : random_mask(), env.now);
        errors.quiet_lines[owned[i]] = 1;
      end
      errors.plan(page, 0, 25, 0);
      touch(page, 0, 24, tenant);
      env.wait_frame_take(page, 0, 5000, take, frame);
      if (take == NEVER) begin
        tb_log::error($sformatf("round %0d: page %h never got a frame", round, page));
        continue;
      end
      entry = env.ctx.tiers.frame_entry(frame);
      page_tenant[page] = entry[29:26];
      env.cycles(40 * round);
      foreach (owned[i]) begin
        evicts.push_back(env.host.request(HREQ_DIRTYEVICT, owned[i], 0, '0, '0, 0));
        env.cycles(4 + pick(8));
      end
      foreach (evicts[i]) env.wait_req(evicts[i]);
      wait_op_end(page, take, MIGERR_OP_LIMIT, committed, aborted);
      tb_log::check(aborted && !committed, $sformatf(
                    "round %0d: promotion of page %h: aborted %0d committed %0d, want an abort",
                    round, page, aborted, committed));
      env.wait_memory_quiet(500);
      collect_faults();
      errors.disarm(page);

      // A write-back that reached DDR5 near the failed copy read of its line
      foreach (env.ctx.ddr.planned_hits[h]) begin
        longint unsigned line = env.ctx.ddr.planned_hits[h].line;
        cycle_t at = env.ctx.ddr.planned_hits[h].at;
        if (page_of(line_t'(line)) != page) continue;
        if (env.ctx.ddr.count_between(1, line, at > 200 ? at - 200 : 0, at + 200) > 0) begin
          near++;
          tb_log::count("migerr_dirty_evict_at_failed_read");
        end
      end
      entry = env.ctx.tiers.remap_entry(page);
      tb_log::check(!entry[REMAP_IN_HBM], $sformatf(
                    "round %0d: page %h in HBM (entry %h) after a failed copy read", round, page,
                    entry));
      check_frame_released(frame, take, $sformatf("round %0d", round));
      foreach (owned[i]) check_line(owned[i], i % NUM_DEV_PORTS);
      check_page_both_sides(page, tenant);
      collect_faults();
    end
    $display("migerr_dirty_evict: %0d write-backs within 200 cycles of a failed copy read", near);
    judge_copy_faults(pages, "migerr_dirty_evict");
    require_cover("migerr_dirty_evict_at_failed_read");
    env.ctx.tiers.check_at_rest("end of migerr_dirty_evict");
    check_migration_counters();
  endtask
endclass
