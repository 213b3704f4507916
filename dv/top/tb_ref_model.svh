// Flat-memory reference model: the last written value of every byte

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
    if (done < other.issue) return 1;
    if (stream >= 0 && stream == other.stream && other.order > order) return 1;
    if (burst >= 0 && burst == other.burst && other.beat > beat) return 1;
    return 0;
  endfunction
endclass

// A read in flight and every value it may still return
class tb_read_rec;
  line_t line;
  cycle_t issue;
  line_mask_t masks[$];
  line_data_t values[$];

  function void allow(line_mask_t mask, line_data_t value);
    masks.push_back(mask);
    values.push_back(value);
  endfunction
endclass

class tb_line_state;
  line_data_t base;
  byte unsigned extra[int][$];
  tb_write_rec recs[$];
  tb_read_rec reads[$];
  bit [255:0] seen[];
  bit unchecked;
endclass

class tb_ref_model;
  tb_line_state lines[line_t];
  bit track_history;
  int unsigned mismatches;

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
    tb_write_rec  rec = new(line, mask, data, issue, stream, order, burst, beat);
    state.recs.push_back(rec);
    note_history(state, data, mask);
    foreach (state.reads[i]) state.reads[i].allow(mask, data);
    return rec;
  endfunction

  function void write_end(tb_write_rec rec, cycle_t now);
    rec.done = now;
    tidy(state_of(rec.line));
  endfunction

  // A store into a line the host holds exclusive takes effect at once
  function void instant_write(line_t line, line_mask_t mask, line_data_t data, cycle_t now);
    tb_write_rec rec = write_begin(line, mask, data, now, -1, 0, -1, 0);
    write_end(rec, now);
  endfunction

  // Takes what a read issued now may return: the settled candidates and every write in flight
  function tb_read_rec read_begin(line_t line, cycle_t now);
    tb_line_state state = state_of(line);
    tb_read_rec read = new();
    line_mask_t live[$];
    line_mask_t covered;
    read.line  = line;
    read.issue = now;
    live_masks(state, now, live, covered);
    read.allow(~covered, state.base);
    foreach (state.extra[b]) begin
      foreach (state.extra[b][j]) begin
        line_mask_t mask = '0;
        line_data_t value = '0;
        mask[b] = 1'b1;
        value[b*8+:8] = state.extra[b][j];
        if (!covered[b]) read.allow(mask, value);
      end
    end
    foreach (state.recs[i]) begin
      if (live[i] != '0) read.allow(live[i], state.recs[i].data);
      else if (state.recs[i].done >= now) read.allow(state.recs[i].mask, state.recs[i].data);
    end
    state.reads.push_back(read);
    return read;
  endfunction

  // Ends a read; checks its data when asked
  function bit read_end(tb_read_rec read, cycle_t now, line_data_t data, bit check, string who);
    tb_line_state state;
    bit ok = 1;
    if (read == null) return 1;
    state = state_of(read.line);
    foreach (state.reads[i]) begin
      if (state.reads[i] == read) begin
        state.reads.delete(i);
        break;
      end
    end
    if (check && !state.unchecked) begin
      string why;
      tb_log::checks++;
      ok = read_matches(read, data, why);
      if (!ok) begin
        mismatches++;
        tb_log::error($sformatf(
                      "%s line %h issued %0d returned %0d: %s", who, read.line, read.issue, now, why
                      ));
      end else if (state.recs.size() == 0 && state.reads.size() == 0) begin
        // A quiet read settles which of several candidates the line holds
        state.base = data;
        state.extra.delete();
      end
    end
    tidy(state);
    return ok;
  endfunction

  function bit read_matches(tb_read_rec read, line_data_t data, output string why);
    for (int b = 0; b < LINE_BYTES; b++) begin
      byte unsigned seen_byte = data[b*8+:8];
      byte unsigned values[$];
      bit found = 0;
      foreach (read.masks[i]) begin
        if (read.masks[i][b]) begin
          if (read.values[i][b*8+:8] == seen_byte) begin
            found = 1;
            break;
          end
          values.push_back(read.values[i][b*8+:8]);
        end
      end
      if (!found) begin
        why = $sformatf("byte %0d is %02x, allowed%s", b, seen_byte, hex_byte_list(values));
        return 0;
      end
    end
    return 1;
  endfunction

  // Bytes each write may still supply to a read issued at time start
  function void live_masks(tb_line_state state, cycle_t start, ref line_mask_t live[$],
                           ref line_mask_t covered);
    live.delete();
    covered = '0;
    foreach (state.recs[i]) begin
      line_mask_t hidden = '0;
      if (state.recs[i].done >= start) begin
        live.push_back('0);
        continue;
      end
      foreach (state.recs[k]) begin
        if (k != i && state.recs[k].done < start && state.recs[i].overtaken_by(state.recs[k])) begin
          hidden |= state.recs[k].mask;
        end
      end
      live.push_back(state.recs[i].mask & ~hidden);
      covered |= state.recs[i].mask;
    end
  endfunction

  function void allowed_bytes(tb_line_state state, int b, cycle_t start, cycle_t now,
                              ref line_mask_t live[$], line_mask_t covered,
                              ref byte unsigned values[$]);
    values.delete();
    if (!covered[b]) begin
      values.push_back(state.base[b*8+:8]);
      if (state.extra.exists(b)) foreach (state.extra[b][j]) values.push_back(state.extra[b][j]);
    end
    foreach (state.recs[i]) begin
      if (live[i][b]) values.push_back(state.recs[i].data[b*8+:8]);
      else if (state.recs[i].mask[b] && state.recs[i].issue <= now
               && state.recs[i].done >= start) begin
        values.push_back(state.recs[i].data[b*8+:8]);
      end
    end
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

  // Folds completed writes into the base once nothing can still see them apart
  function void tidy(tb_line_state state);
    bit pending = 0;
    foreach (state.recs[i]) if (state.recs[i].done == NEVER) pending = 1;
    if (state.recs.size() == 0) return;
    if (!pending && state.reads.size() == 0) begin
      line_mask_t live[$];
      line_mask_t covered;
      byte unsigned values[$];
      line_data_t next_base = state.base;
      byte unsigned next_extra[int][$];
      byte unsigned others[$];
      live_masks(state, NEVER, live, covered);
      for (int b = 0; b < LINE_BYTES; b++) begin
        allowed_bytes(state, b, NEVER, NEVER, live, covered, values);
        // Completed writes have done < NEVER, so only the live ones are listed here
        if (values.size() == 0) continue;
        next_base[b*8+:8] = values[0];
        others.delete();
        for (int j = 1; j < values.size(); j++) begin
          bit dup = 0;
          for (int k = 0; k < j; k++) if (values[k] == values[j]) dup = 1;
          if (!dup) others.push_back(values[j]);
        end
        if (others.size() > 0) next_extra[b] = others;
      end
      state.base  = next_base;
      state.extra = next_extra;
      state.recs.delete();
    end else if (state.recs.size() > 8) begin
      // Reads carry their own candidates, so a write hidden by later ones can go
      tb_write_rec kept[$];
      foreach (state.recs[i]) begin
        line_mask_t hidden = '0;
        if (state.recs[i].done == NEVER) begin
          kept.push_back(state.recs[i]);
          continue;
        end
        foreach (state.recs[k]) begin
          if (k != i && state.recs[k].done != NEVER && state.recs[i].overtaken_by(
                  state.recs[k]
              )) begin
            hidden |= state.recs[k].mask;
          end
        end
        if ((state.recs[i].mask & ~hidden) != '0) kept.push_back(state.recs[i]);
      end
      state.recs = kept;
    end
  endfunction

  // After a reset or an invalidate a line may hold any value it ever held
  function void forget(line_t line);
    tb_line_state state = state_of(line);
    if (!track_history) begin
      state.unchecked = 1;
      return;
    end
    state.recs.delete();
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

  // Reads in flight are lost with a reset
  function void forget_all();
    foreach (lines[line]) begin
      lines[line].reads.delete();
      forget(line);
    end
  endfunction
endclass
