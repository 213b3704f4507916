// Flat-memory reference model: the writes that each line may hold

typedef bit [MODEL_RECS_MAX-1:0] tb_rec_set_t;

// One write to one line, from a device beat, a WrLine or a host store
class tb_write_rec;
  line_t line;
  cycle_t issue;
  cycle_t done;
  line_mask_t mask;
  line_data_t data;
  longint stream;
  longint order;
  longint burst;
  int beat;
  // In flight when an invalidate of its line ended, so it may have been dropped with the line
  bit droppable;

  function new(line_t line, line_mask_t mask, line_data_t data, cycle_t issue, longint stream,
               longint order, longint burst, int beat);
    this.line   = line;
    this.mask   = mask;
    this.data   = data;
    this.issue  = issue;
    this.done   = NEVER;
    this.stream = stream;
    this.order  = order;
    this.burst  = burst;
    this.beat   = beat;
  endfunction

  // The other write is certainly applied after this one
  function bit overtaken_by(tb_write_rec other);
    if (other == this) return 0;
    if (done < other.issue) return 1;
    if (stream >= 0 && stream == other.stream && other.order > order) return 1;
    if (burst >= 0 && burst == other.burst && other.beat > beat) return 1;
    return 0;
  endfunction
endclass

// A read in flight: the settled line at its issue and every write it may see
class tb_read_rec;
  line_t line;
  cycle_t issue;
  line_data_t base;
  byte unsigned extra[int][$];
  tb_write_rec recs[$];
  bit required[$];
  bit skip;

  function void add(tb_write_rec rec, bit must);
    recs.push_back(rec);
    required.push_back(must);
  endfunction
endclass

class tb_line_state;
  line_data_t base;
  byte unsigned extra[int][$];
  tb_write_rec recs[$];
  tb_read_rec reads[$];
  bit [255:0] seen[];
  bit unchecked;
  bit in_doubt;
endclass

class tb_ref_model;
  tb_line_state lines[line_t];
  bit track_history;
  int unsigned mismatches;
  int unsigned undecided;
  longint store_order;

  // Environment self-check: the write with this number (counted from 1) is recorded with one
  // bit flipped
  longint unsigned writes_seen;
  longint unsigned corrupt_write = 0;

  function tb_line_state state_of(line_t line);
    if (!lines.exists(line)) begin
      tb_line_state state = new();
      state.base  = '0;
      lines[line] = state;
      note_history(state, state.base, '1);
    end
    return lines[line];
  endfunction

  function void note_history(tb_line_state state, line_data_t data, line_mask_t mask);
    if (!track_history) return;
    if (state.seen.size() == 0) begin
      state.seen = new[LINE_BYTES];
      for (int b = 0; b < LINE_BYTES; b++) state.seen[b][state.base[b*8+:8]] = 1'b1;
    end
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (mask[b]) state.seen[b][data[b*8+:8]] = 1'b1;
    end
  endfunction

  // Backdoor preload, matched by a write into the memory model
  function void preload(line_t line, line_data_t data);
    tb_line_state state = state_of(line);
    state.base = data;
    state.extra.delete();
    state.recs.delete();
    note_history(state, data, '1);
  endfunction

  function tb_write_rec write_begin(line_t line, line_mask_t mask, line_data_t data, cycle_t issue,
                                    longint stream, longint order, longint burst, int beat);
    tb_line_state state = state_of(line);
    tb_write_rec  rec;
    writes_seen++;
    if (writes_seen == corrupt_write) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (mask[b]) begin
          data[b*8] = ~data[b*8];
          $display("selfcheck: model write %0d to line %h recorded with byte %0d changed",
                   writes_seen, line, b);
          break;
        end
      end
    end
    rec = new(line, mask, data, issue, stream, order, burst, beat);
    state.recs.push_back(rec);
    note_history(state, data, mask);
    foreach (state.reads[i]) state.reads[i].add(rec, 0);
    return rec;
  endfunction

  function void write_end(tb_write_rec rec, cycle_t now);
    rec.done = now;
    tidy(state_of(rec.line));
  endfunction

  // A write the block refused never lands, so no read may see it, including reads in flight
  function void write_cancel(tb_write_rec rec);
    tb_line_state state = state_of(rec.line);
    foreach (state.recs[i]) begin
      if (state.recs[i] == rec) begin
        state.recs.delete(i);
        break;
      end
    end
    foreach (state.reads[r]) begin
      for (int i = state.reads[r].recs.size() - 1; i >= 0; i--) begin
        if (state.reads[r].recs[i] == rec) begin
          state.reads[r].recs.delete(i);
          state.reads[r].required.delete(i);
        end
      end
    end
    tidy(state);
  endfunction

  // A dropped write-back leaves the line as memory holds it. Only for a line with no write in
  // flight and no read outstanding.
  function void write_back_lost(line_t line, line_data_t memory_data);
    tb_line_state state = state_of(line);
    foreach (state.recs[i]) begin
      if (state.recs[i].done == NEVER) begin
        tb_log::error($sformatf("model: write-back of line %h lost with a write in flight", line));
      end
    end
    tb_log::check(state.reads.size() == 0, $sformatf(
                  "model: write-back of line %h lost with a read in flight", line));
    state.base = memory_data;
    state.extra.delete();
    state.recs.delete();
    note_history(state, memory_data, '1);
  endfunction

  // A store into a line the host holds exclusive takes effect at once, in store order
  function void instant_write(line_t line, line_mask_t mask, line_data_t data, cycle_t now);
    tb_write_rec rec;
    store_order++;
    rec = write_begin(line, mask, data, now, HOST_STORE_STREAM, store_order, -1, 0);
    write_end(rec, now);
  endfunction

  // Takes the settled line and every write a read issued now may see
  function tb_read_rec read_begin(line_t line, cycle_t now);
    tb_line_state state = state_of(line);
    tb_read_rec   read = new();
    read.line  = line;
    read.issue = now;
    read.base  = state.base;
    read.extra = state.extra;
    read.skip  = state.in_doubt;
    foreach (state.recs[i]) begin
      read.add(state.recs[i], state.recs[i].done < now && !state.recs[i].droppable);
    end
    state.reads.push_back(read);
    return read;
  endfunction

  // Ends a read; checks its data when asked
  function bit read_end(tb_read_rec read, cycle_t now, line_data_t data, bit check, string who);
    tb_line_state state;
    bit ok = 1;
    bit all_before = 1;
    if (read == null) return 1;
    state = state_of(read.line);
    foreach (state.reads[i]) begin
      if (state.reads[i] == read) begin
        state.reads.delete(i);
        break;
      end
    end
    if (check && !state.unchecked && !read.skip) begin
      string why;
      tb_log::checks++;
      ok = read_matches(read, data, why);
      if (!ok) begin
        mismatches++;
        tb_log::error($sformatf(
                      "%s line %h issued %0d returned %0d: %s", who, read.line, read.issue, now, why
                      ));
        if (mismatches <= 4) describe_read(read, data);
      end else begin
        // A read issued after every write had completed settles the line
        foreach (state.recs[i]) if (state.recs[i].done >= read.issue) all_before = 0;
        if (all_before && state.reads.size() == 0) begin
          state.base = data;
          state.extra.delete();
          state.recs.delete();
        end
      end
    end
    tidy(state);
    return ok;
  endfunction

  // The writes a failed read was judged against, for the log
  function void describe_read(tb_read_rec read, line_data_t data);
    $display("  returned %h", data);
    $display("  settled  %h", read.base);
    foreach (read.recs[i]) begin
      $display("  write %0d: issued %0d done %0d stream %0d burst %0d beat %0d %s mask %h data %h",
               i, read.recs[i].issue, read.recs[i].done, read.recs[i].stream, read.recs[i].burst,
               read.recs[i].beat, read.required[i] ? "required" : "optional", read.recs[i].mask,
               read.recs[i].data);
    end
  endfunction

  // Why a line has no single settled value, for the log
  function void describe_line(line_t line);
    tb_line_state state = state_of(line);
    $display("  line %h settled %h, %0d bytes with older values, unchecked %0d, in doubt %0d",
             line, state.base, state.extra.size(), state.unchecked, state.in_doubt);
    foreach (state.recs[i]) begin
      $display(
          "  write %0d: issued %0d done %0d stream %0d order %0d burst %0d beat %0d%s mask %h data %h",
          i, state.recs[i].issue, state.recs[i].done, state.recs[i].stream, state.recs[i].order,
          state.recs[i].burst, state.recs[i].beat, state.recs[i].droppable ? " droppable" : "",
          state.recs[i].mask, state.recs[i].data);
    end
    foreach (state.reads[i]) $display("  read %0d in flight: issued %0d", i, state.reads[i].issue);
  endfunction

  // Per byte, the value of the settled line or of any write the read may see
  function bit byte_allowed(tb_read_rec read, int b, byte unsigned value,
                            ref byte unsigned values[$]);
    values.delete();
    values.push_back(read.base[b*8+:8]);
    if (read.extra.exists(b)) foreach (read.extra[b][j]) values.push_back(read.extra[b][j]);
    foreach (read.recs[i]) if (read.recs[i].mask[b]) values.push_back(read.recs[i].data[b*8+:8]);
    foreach (values[i]) if (values[i] == value) return 1;
    return 0;
  endfunction

  // The read must return the line as it stood at one instant: the settled line with some
  // order of writes applied, every write completed before the read issued among them
  function bit read_matches(tb_read_rec read, line_data_t data, output string why);
    int n = read.recs.size();
    line_mask_t base_ok = '0;
    line_mask_t rec_ok[$];
    tb_rec_set_t after[$];
    tb_rec_set_t closure[$];
    tb_rec_set_t leave[$];
    tb_rec_set_t all = '0;
    tb_rec_set_t needed = '0;
    tb_rec_set_t pending[$];
    bit visited[tb_rec_set_t];
    int unsigned steps = 0;

    // Bytes that match per source
    for (int b = 0; b < LINE_BYTES; b++) begin
      byte unsigned values[$];
      if (!byte_allowed(read, b, data[b*8+:8], values)) begin
        why = $sformatf("byte %0d is %02x, allowed%s", b, data[b*8+:8], hex_byte_list(values));
        return 0;
      end
      if (data[b*8+:8] == read.base[b*8+:8]) base_ok[b] = 1'b1;
      if (read.extra.exists(b)) begin
        foreach (read.extra[b][j]) if (read.extra[b][j] == data[b*8+:8]) base_ok[b] = 1'b1;
      end
    end
    if (n > MODEL_RECS_MAX) begin
      undecided++;
      why = $sformatf("%0d writes to compare, more than the model handles", n);
      return 0;
    end
    foreach (read.recs[i]) begin
      line_mask_t same = '0;
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (read.recs[i].data[b*8+:8] == data[b*8+:8]) same[b] = 1'b1;
      end
      rec_ok.push_back(same | ~read.recs[i].mask);
      all[i] = 1'b1;
      if (read.required[i]) needed[i] = 1'b1;
    end

    // Known order between the writes, and everything that follows each one
    foreach (read.recs[i]) begin
      tb_rec_set_t next = '0;
      foreach (read.recs[j]) if (read.recs[i].overtaken_by(read.recs[j])) next[j] = 1'b1;
      after.push_back(next);
    end
    foreach (read.recs[i]) begin
      tb_rec_set_t reach = after[i];
      tb_rec_set_t grown;
      do begin
        grown = reach;
        foreach (read.recs[j]) if (reach[j]) reach |= after[j];
      end while (reach != grown);
      closure.push_back(reach | (tb_rec_set_t'(1) << i));
    end

    // A write left out is not applied yet, and neither is anything after it. A droppable write
    // may instead have been dropped, which leaves the writes after it in place.
    foreach (read.recs[i]) begin
      leave.push_back(read.recs[i].droppable ? (tb_rec_set_t'(1) << i) : closure[i]);
    end

    // Quick pass: leave out every stuck write that has no stuck follower, until none is left
    begin
      tb_rec_set_t left_out = '0;
      forever begin
        tb_rec_set_t kept = all & ~left_out;
        tb_rec_set_t peeled;
        tb_rec_set_t dropped = '0;
        line_mask_t  open;
        peel(read, kept, after, rec_ok, peeled, open);
        if (peeled == kept) begin
          if ((open & ~base_ok) == '0) return 1;
          break;
        end
        for (int i = 0; i < n; i++) begin
          if (kept[i] && !peeled[i] && (after[i] & kept & ~peeled) == '0) dropped |= leave[i];
        end
        if ((dropped & needed) != '0) break;
        left_out |= dropped;
      end
    end

    // Full search over the writes left out, each left-out set closed under known order
    pending.push_back('0);
    while (pending.size() > 0) begin
      tb_rec_set_t left_out = pending.pop_back();
      tb_rec_set_t kept = all & ~left_out;
      tb_rec_set_t peeled;
      line_mask_t  open;
      if (visited.exists(left_out)) continue;
      visited[left_out] = 1;
      steps++;
      if (steps > MODEL_SEARCH_MAX) begin
        undecided++;
        why = $sformatf("whole-line check undecided after %0d steps over %0d writes", steps, n);
        return 0;
      end
      peel(read, kept, after, rec_ok, peeled, open);
      if (peeled == kept) begin
        if ((open & ~base_ok) == '0) return 1;
        continue;
      end

      // Any working choice leaves out a stuck write with no stuck follower, so branch on those
      for (int i = 0; i < n; i++) begin
        if (!kept[i] || peeled[i] || (after[i] & kept & ~peeled) != '0) continue;
        if ((leave[i] & needed) == '0) pending.push_back(left_out | leave[i]);
      end
    end
    why = $sformatf(
        "every byte has an allowed value, but no order of the %0d writes gives the line", n);
    return 0;
  endfunction

  // Peels kept writes off the line from the last applied backwards, as far as they match
  function void peel(tb_read_rec read, tb_rec_set_t kept, ref tb_rec_set_t after[$],
                     ref line_mask_t rec_ok[$], output tb_rec_set_t peeled,
                     output line_mask_t open);
    bit progress;
    peeled = '0;
    open   = '1;
    do begin
      progress = 0;
      for (int i = 0; i < read.recs.size(); i++) begin
        if (!kept[i] || peeled[i]) continue;
        if ((after[i] & kept & ~peeled) != '0) continue;
        if ((open & ~rec_ok[i]) != '0) continue;
        peeled[i] = 1'b1;
        open &= ~read.recs[i].mask;
        progress = 1;
      end
    end while (progress);
  endfunction

  // The one value a settled line must hold, for backdoor checks of memory
  function bit settled_value(line_t line, output line_data_t data);
    tb_line_state state = state_of(line);
    tidy(state);
    data = state.base;
    if (state.recs.size() != 0 || state.extra.size() != 0) return 0;
    return 1;
  endfunction

  function bit is_unchecked(line_t line);
    return lines.exists(line) && lines[line].unchecked;
  endfunction

  function void mark_unchecked(line_t line);
    tb_line_state state = state_of(line);
    state.unchecked = 1;
  endfunction

  // Bytes each write may still show once every write has completed. A droppable write hides
  // nothing, because it may be gone.
  function void live_masks(tb_line_state state, ref line_mask_t live[$]);
    live.delete();
    foreach (state.recs[i]) begin
      line_mask_t hidden = '0;
      foreach (state.recs[k]) begin
        if (k != i && !state.recs[k].droppable && state.recs[i].overtaken_by(state.recs[k])) begin
          hidden |= state.recs[k].mask;
        end
      end
      live.push_back(state.recs[i].mask & ~hidden);
    end
  endfunction

  // Folds completed writes into the settled line when their order leaves one result
  function void tidy(tb_line_state state);
    bit pending = 0;
    foreach (state.recs[i]) if (state.recs[i].done == NEVER) pending = 1;
    if (state.recs.size() == 0) return;
    if (!pending && state.reads.size() == 0) begin
      line_mask_t live[$];
      line_data_t next_base = state.base;
      line_mask_t decided = '0;
      bit single = 1;
      live_masks(state, live);
      foreach (state.recs[i]) if (state.recs[i].droppable && live[i] != '0) single = 0;
      for (int b = 0; b < LINE_BYTES; b++) begin
        foreach (state.recs[i]) begin
          if (!live[i][b]) continue;
          if (decided[b] && next_base[b*8+:8] != state.recs[i].data[b*8+:8]) single = 0;
          next_base[b*8+:8] = state.recs[i].data[b*8+:8];
          decided[b] = 1'b1;
        end
      end
      if (single) begin
        state.base = next_base;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (decided[b] && state.extra.exists(b)) state.extra.delete(b);
        end
        state.recs.delete();
        return;
      end
    end

    // Writes whose order is open stay until a quiet read settles the line
    if (state.recs.size() > 8) begin
      // Reads hold their own writes, so a completed write hidden by later ones can go
      tb_write_rec kept[$];
      foreach (state.recs[i]) begin
        line_mask_t hidden = '0;
        if (state.recs[i].done == NEVER) begin
          kept.push_back(state.recs[i]);
          continue;
        end
        foreach (state.recs[k]) begin
          if (k != i && state.recs[k].done != NEVER && !state.recs[k].droppable
              && state.recs[i].overtaken_by(state.recs[k])) begin
            hidden |= state.recs[k].mask;
          end
        end
        if ((state.recs[i].mask & ~hidden) != '0) kept.push_back(state.recs[i]);
      end
      state.recs = kept;
    end
  endfunction

  // After a reset or an invalidate a line may hold any value it ever held. After an invalidate,
  // a write still in flight may yet land after later writes, so it stays.
  function void forget(line_t line, bit keep_in_flight = 0);
    tb_line_state state = state_of(line);
    tb_write_rec in_flight[$];
    if (!track_history) begin
      state.unchecked = 1;
      return;
    end
    foreach (state.recs[i]) begin
      if (keep_in_flight && state.recs[i].done == NEVER) begin
        state.recs[i].droppable = 1;
        in_flight.push_back(state.recs[i]);
      end
    end
    state.recs = in_flight;
    state.extra.delete();
    if (state.seen.size() == 0) return;
    for (int b = 0; b < LINE_BYTES; b++) begin
      byte unsigned values[$];
      for (int v = 0; v < 256; v++) begin
        if (state.seen[b][v] && v != state.base[b*8+:8]) values.push_back(byte'(v));
      end
      if (values.size() > 0) state.extra[b] = values;
    end
  endfunction

  // While an invalidate runs, a line may drop back to memory at any moment, even after a read
  // has settled it, so reads that overlap that time are not checked
  function void doubt(line_t line);
    tb_line_state state = state_of(line);
    state.in_doubt = 1;
    foreach (state.reads[i]) state.reads[i].skip = 1;
  endfunction

  function void end_doubt(line_t line);
    tb_line_state state = state_of(line);
    state.in_doubt = 0;
    forget(line, 1);
  endfunction

  // Reads in flight are lost with a reset
  function void forget_all();
    foreach (lines[line]) begin
      lines[line].reads.delete();
      forget(line);
    end
  endfunction
endclass
