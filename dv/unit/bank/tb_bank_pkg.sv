// Bank testbench classes: reference model, lane and host models, environment and tests
package tb_bank_pkg;
  import akm_pkg::*;

  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [STRB_W-1:0] be_t;
  typedef logic [TENANT_W-1:0] tenant_t;

  localparam be_t FULL_BE = '1;
  localparam int unsigned DEV_TAGS = ROB_SLOTS;
  localparam int unsigned ERRORS_PRINTED = 30;

  // Replay queue room of the bank's description: 36 entries, 4 of them kept for probes
  localparam int unsigned REPLAY_ROOM = 36;
  localparam int unsigned PROBE_ROOM = 4;

  typedef enum int {
    HOST_I,
    HOST_S,
    HOST_E,
    HOST_M
  } host_state_e;

  class tb_log;
    static int unsigned errors;
    static longint unsigned cycle;
    static int unsigned events[string];

    static function void error(string message);
      if (errors < ERRORS_PRINTED) $display("ERROR [cycle %0d] %s", cycle, message);
      else if (errors == ERRORS_PRINTED) $display("ERROR further errors are not printed");
      errors++;
    endfunction

    static function void info(string message);
      $display("[cycle %0d] %s", cycle, message);
    endfunction

    static function void count(string name, int unsigned amount = 1);
      if (events.exists(name)) events[name] += amount;
      else events[name] = amount;
    endfunction

    static function int unsigned seen(string name);
      return events.exists(name) ? events[name] : 0;
    endfunction

    // +TRACE=<line in hex> prints every event of one line
    static bit tracing;
    static logic [LINE_ADDR_W-1:0] trace_line;

    static function void trace(logic [LINE_ADDR_W-1:0] line, string message);
      if (tracing && line == trace_line)
        $display("[cycle %0d] trace %08h: %s", cycle, line, message);
    endfunction

    static function void report();
      foreach (events[name]) $display("cover %-28s %0d", name, events[name]);
    endfunction
  endclass

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int unsigned pick(int unsigned count);
    return count <= 1 ? 0 : $urandom_range(count - 1);
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int i = 0; i < DATA_W / 32; i++) data[i*32+:32] = $urandom;
    return data;
  endfunction

  // Byte masks of the shapes that AXI beats produce, plus scattered bytes
  function automatic be_t random_be();
    be_t be;
    int unsigned first;
    int unsigned length;
    be = '0;
    case ($urandom_range(
        3
    ))
      0: begin
        be[31:0]  = $urandom;
        be[63:32] = $urandom;
      end
      1: begin
        first  = $urandom_range(63);
        length = $urandom_range(64 - first, 1);
        for (int i = 0; i < 64; i++) be[i] = (i >= first) && (i < first + length);
      end
      2: be[$urandom_range(63)] = 1'b1;
      default: begin
        length = 1 << $urandom_range(5);
        first  = length * $urandom_range(64 / length - 1);
        for (int i = 0; i < 64; i++) be[i] = (i >= first) && (i < first + length);
      end
    endcase
    if (be == '0) be[0] = 1'b1;
    if (be == FULL_BE) be[63] = 1'b0;
    return be;
  endfunction

  function automatic data_t merge(data_t old_data, data_t new_data, be_t be);
    data_t result;
    result = old_data;
    for (int i = 0; i < STRB_W; i++) begin
      if (be[i]) result[i*8+:8] = new_data[i*8+:8];
    end
    return result;
  endfunction

  // Memory contents before anything is written, a fixed function of the line
  function automatic data_t initial_data(line_t line);
    data_t data;
    for (int i = 0; i < DATA_W / 32; i++) begin
      data[i*32+:32] = (line * 32'h9E37_79B1) ^ (i * 32'h85EB_CA77) ^ 32'h5BD1_E995;
    end
    return data;
  endfunction

  function automatic string data_diff(data_t seen, data_t expected);
    string text;
    int unsigned shown;
    text  = "";
    shown = 0;
    for (int i = 0; i < STRB_W && shown < 4; i++) begin
      if (seen[i*8+:8] != expected[i*8+:8]) begin
        text = {
          text, $sformatf(" byte %0d seen %02h expected %02h;", i, seen[i*8+:8], expected[i*8+:8])
        };
        shown++;
      end
    end
    return text;
  endfunction

  // One request on the line request channel, and what the model expects of it
  class bank_op;
    akm_op_e op;
    int unsigned src;
    line_t line;
    tenant_t tenant;
    int unsigned tag;
    be_t be;
    data_t data;

    longint unsigned seq;
    longint unsigned issue_cycle;
    longint unsigned accept_cycle;
    longint unsigned answer_cycle;
    bit accepted;
    bit resolved;
    bit answered;
    bit got_err;
    data_t got_data;
    data_t expected;
    bit expect_err;
    int unsigned lowest;
    int unsigned version;
    bit bias_logged;

    function new(akm_op_e op, int unsigned src, line_t line, tenant_t tenant, int unsigned tag = 0,
                 be_t be = '0, data_t data = '0);
      this.op = op;
      this.src = src;
      this.line = line;
      this.tenant = tenant;
      this.tag = tag;
      this.be = be;
      this.data = data;
    endfunction

    function bit is_device();
      return op == OP_DEV_RD || op == OP_DEV_WR;
    endfunction

    function bit is_host();
      return op == OP_H_RDSHARED || op == OP_H_RDOWN || op == OP_H_WRLINE ||
          op == OP_H_DIRTYEVICT || op == OP_H_CLEANEVICT;
    endfunction

    function bit is_probe();
      return op == OP_PRB_FLUSH_LINE || op == OP_PRB_INV_LINE || op == OP_PRB_FLUSH_WAY ||
          op == OP_PRB_INV_WAY || op == OP_PRB_FLIP_HOST || op == OP_PRB_FLIP_DEV;
    endfunction

    function bit is_way_probe();
      return op == OP_PRB_FLUSH_WAY || op == OP_PRB_INV_WAY;
    endfunction

    function akm_line_req_t pack();
      akm_line_req_t req;
      req.op = op;
      req.src = src[SRC_W-1:0];
      req.line = line;
      req.tenant = tenant;
      req.tag = tag[REQ_TAG_W-1:0];
      req.be = be;
      req.data = data;
      return req;
    endfunction

    function string describe();
      return $sformatf(
          "%s src %0d tag %0d line %08h tenant %0d seq %0d accepted at %0d",
          op.name(),
          src,
          tag,
          line,
          tenant,
          seq,
          accept_cycle
      );
    endfunction
  endclass

  class op_list;
    bank_op items[$];
  endclass

  class version_list;
    data_t data[$];
  endclass

  // Flat memory with host and device ownership. Requests to one line take effect in the
  // order the bank accepts them, and every write makes a new version of its line, so a read
  // must return exactly the version as of its acceptance. While the host may be writing its
  // own copy (from the acceptance of its RdOwn until it gives the line up) later requests to
  // the line wait here and take effect when the host gives it up, so they see its writes.
  class ref_model;
    version_list versions[line_t];
    int unsigned floor[line_t];
    bit host_excl[line_t];
    op_list pending[line_t];
    bit fill_fails[line_t];
    longint unsigned seq;

    function void touch(line_t line);
      if (versions.exists(line)) return;
      versions[line] = new();
      versions[line].data.push_back(initial_data(line));
      floor[line] = 0;
    endfunction

    function bit known(line_t line);
      return versions.exists(line);
    endfunction

    function data_t get(line_t line);
      touch(line);
      return versions[line].data[versions[line].data.size()-1];
    endfunction

    function int unsigned newest(line_t line);
      touch(line);
      return versions[line].data.size() - 1;
    endfunction

    function void add_version(line_t line, data_t data);
      touch(line);
      versions[line].data.push_back(data);
      tb_log::trace(line, $sformatf("model version %0d %0128h", newest(line), data));
    endfunction

    // Newest version at or above the lowest allowed one that equals the data, or -1
    function int find_version(line_t line, data_t data, int unsigned lowest);
      touch(line);
      for (int i = versions[line].data.size() - 1; i >= int'(lowest); i--) begin
        if (versions[line].data[i] == data) return i;
      end
      return -1;
    endfunction

    // For error reports: which line and version the data belongs to
    function string whose(data_t data);
      foreach (versions[line]) begin
        foreach (versions[line].data[i]) begin
          if (versions[line].data[i] == data)
            return $sformatf(" (data is version %0d of line %08h)", i, line);
        end
      end
      return " (data is no version of any line)";
    endfunction

    function void completed(line_t line, int unsigned version);
      touch(line);
      if (version > floor[line]) floor[line] = version;
    endfunction

    function bit excl(line_t line);
      return host_excl.exists(line) && host_excl[line];
    endfunction

    function bit blocked(line_t line);
      if (excl(line)) return 1'b1;
      return pending.exists(line) && pending[line].items.size() != 0;
    endfunction

    function int unsigned pending_count();
      int unsigned total;
      total = 0;
      foreach (pending[line]) total += pending[line].items.size();
      return total;
    endfunction

    function void accept(bank_op op, longint unsigned cycle);
      seq++;
      op.seq = seq;
      op.accept_cycle = cycle;
      op.accepted = 1'b1;
      if (op.is_probe()) begin
        op.resolved = 1'b1;
        return;
      end
      touch(op.line);
      if (blocked(op.line)) begin
        if (!pending.exists(op.line)) pending[op.line] = new();
        pending[op.line].items.push_back(op);
        tb_log::trace(op.line, $sformatf("model holds seq %0d behind host ownership", op.seq));
      end else begin
        resolve(op);
      end
    endfunction

    function void resolve(bank_op op);
      bit fails;
      data_t current;
      fails = fill_fails.exists(op.line) && fill_fails[op.line];
      current = get(op.line);
      op.resolved = 1'b1;
      op.lowest = floor[op.line];
      op.version = newest(op.line);
      tb_log::trace(
          op.line, $sformatf(
          "model takes seq %0d %s be %016h data %0128h", op.seq, op.op.name(), op.be, op.data));
      case (op.op)
        OP_DEV_RD, OP_H_RDSHARED: begin
          op.expected   = current;
          op.expect_err = fails;
        end
        OP_H_RDOWN: begin
          op.expected   = current;
          op.expect_err = fails;
          if (!fails) host_excl[op.line] = 1'b1;
        end
        OP_DEV_WR, OP_H_WRLINE: begin
          op.expect_err = fails && op.be != FULL_BE;
          if (!op.expect_err) begin
            add_version(op.line, merge(current, op.data, op.be));
            op.version = newest(op.line);
          end
        end
        default: ;
      endcase
    endfunction

    // The host's copy is final from here on, so later reads must see it
    function void release_host(line_t line);
      bank_op op;
      if (excl(line)) host_excl[line] = 1'b0;
      tb_log::trace(line, "model: host gives up ownership");
      completed(line, newest(line));
      if (!pending.exists(line)) return;
      while (pending[line].items.size() != 0 && !excl(
          line
      )) begin
        op = pending[line].items.pop_front();
        resolve(op);
      end
    endfunction

    function void host_write(line_t line, data_t data);
      if (!excl(line))
        tb_log::error($sformatf("testbench: host wrote line %08h without ownership", line));
      add_version(line, data);
    endfunction

    // Only for quiescent lines whose bank copy was dropped (invalidate probe, lost write-back)
    function void set_value(line_t line, data_t data);
      add_version(line, data);
      completed(line, newest(line));
    endfunction

    // A reset drops every request in flight and the host's ownership with it
    function void drop_in_flight();
      pending.delete();
      host_excl.delete();
    endfunction
  endclass

  class lane_access;
    bit write;
    bit bias_only;
    line_t line;
    tenant_t tenant;
    logic [LANE_TAG_W-1:0] tag;
    data_t data;
    longint unsigned accept_cycle;
    longint unsigned due;
  endclass

  // One cycle's query of the write-back buffer and what the testbench knows of its answer
  class buffer_query;
    bit valid;
    line_t line;
    bit directed;
    bit must_busy;
    bit must_idle;
    string why;
  endclass

  class lane_failure;
    bit write;
    line_t line;
    tenant_t tenant;
  endclass

  // Lane and memory below the bank: sparse memory, random latency, answers in any order
  class lane_model;
    int unsigned bank_id;
    data_t mem[line_t];
    lane_access outstanding[$];
    lane_failure failures[$];

    int unsigned ready_pct;
    int unsigned lat_min;
    int unsigned lat_max;
    bit hold_reads;
    bit hold_writes;
    bit block_writes;
    bit fail_fill[line_t];
    bit device_pages[logic [PAGE_W-1:0]];
    bit flaky[line_t];
    int unsigned flaky_pct;
    int unsigned fail_writes[line_t];

    int unsigned fills_out[NUM_TENANTS];
    int unsigned fills_peak[NUM_TENANTS];
    int unsigned writes_out;
    int unsigned writes_peak;
    int unsigned reads_seen[line_t];
    int unsigned writes_seen[line_t];
    int unsigned writes_done[line_t];
    longint unsigned last_err_fill[line_t];
    data_t lost_data[line_t];
    data_t last_write[line_t];
    int unsigned total_fills;
    int unsigned total_writes;
    int unsigned total_err_fills;
    int unsigned total_err_writes;
    int unsigned total_bias_reads;
    int unsigned bias_reads_seen[line_t];

    function new(int unsigned bank_id);
      this.bank_id = bank_id;
      ready_pct = 100;
      lat_min = 8;
      lat_max = 60;
    endfunction

    function data_t read_mem(line_t line);
      return mem.exists(line) ? mem[line] : initial_data(line);
    endfunction

    function int unsigned count_of(ref int unsigned counts[line_t], input line_t line);
      return counts.exists(line) ? counts[line] : 0;
    endfunction

    function int unsigned reads_of(line_t line);
      return reads_seen.exists(line) ? reads_seen[line] : 0;
    endfunction

    function int unsigned writes_of(line_t line);
      return writes_seen.exists(line) ? writes_seen[line] : 0;
    endfunction

    function int unsigned writes_done_of(line_t line);
      return writes_done.exists(line) ? writes_done[line] : 0;
    endfunction

    function bit device_biased(line_t line);
      return device_pages.exists(page_of(line));
    endfunction

    function int unsigned bias_reads_of(line_t line);
      return bias_reads_seen.exists(line) ? bias_reads_seen[line] : 0;
    endfunction

    // Memory keeps its contents over a reset, and the accesses in flight are lost
    function int unsigned drop_in_flight();
      int unsigned dropped;
      dropped = outstanding.size();
      foreach (outstanding[i]) begin
        tb_log::trace(outstanding[i].line, $sformatf(
                      "lane %s dropped by reset", outstanding[i].write ? "write" : "read"));
      end
      outstanding.delete();
      failures.delete();
      foreach (fills_out[t]) fills_out[t] = 0;
      writes_out = 0;
      return dropped;
    endfunction

    function bit busy(line_t line, bit write);
      foreach (outstanding[i]) begin
        if (outstanding[i].line == line && outstanding[i].write == write) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit ready(bit valid_now, bit write_now);
      if (block_writes && valid_now && write_now) return 1'b0;
      return chance(ready_pct);
    endfunction

    function void accept(akm_lane_req_t req, longint unsigned cycle);
      lane_access access;
      if (bank_of(req.line) != bank_id[BANK_W-1:0]) begin
        tb_log::error($sformatf(
                      "lane %s of line %08h, which belongs to bank %0d",
                      req.write ? "write" : "read",
                      req.line,
                      bank_of(
                          req.line
                      )
                      ));
      end
      // A bias read never reaches memory, so it may meet a write of its line
      foreach (outstanding[i]) begin
        if (outstanding[i].line == req.line && !req.bias_only && !outstanding[i].bias_only) begin
          tb_log::error($sformatf(
                        "lane %s of line %08h while a %s of it is in flight since cycle %0d",
                        req.write ? "write" : "read",
                        req.line,
                        outstanding[i].write ? "write" : "read",
                        outstanding[i].accept_cycle
                        ));
        end
        if (outstanding[i].tag == req.tag && outstanding[i].write == req.write) begin
          tb_log::error($sformatf("lane tag %0d reused while in flight", req.tag));
        end
      end
      if (req.bias_only && req.write)
        tb_log::error($sformatf("bias-only write of line %08h", req.line));
      access = new();
      access.write = req.write;
      access.bias_only = req.bias_only;
      access.line = req.line;
      access.tenant = req.tenant;
      access.tag = req.tag;
      access.data = req.data;
      access.accept_cycle = cycle;
      access.due = cycle + $urandom_range(lat_max, lat_min);
      outstanding.push_back(access);
      tb_log::trace(req.line, $sformatf(
                    "lane %s tag %0d tenant %0d data %0128h",
                    req.write ? "write" : (req.bias_only ? "bias read" : "read"),
                    req.tag,
                    req.tenant,
                    req.data
                    ));
      if (req.write) begin
        writes_seen[req.line] = writes_of(req.line) + 1;
        last_write[req.line]  = req.data;
        total_writes++;
        writes_out++;
        if (writes_out > writes_peak) writes_peak = writes_out;
      end else if (req.bias_only) begin
        bias_reads_seen[req.line] = bias_reads_of(req.line) + 1;
        total_bias_reads++;
        tb_log::count("lane bias reads");
      end else begin
        reads_seen[req.line] = reads_of(req.line) + 1;
        total_fills++;
        fills_out[req.tenant]++;
        if (fills_out[req.tenant] > fills_peak[req.tenant])
          fills_peak[req.tenant] = fills_out[req.tenant];
      end
    endfunction

    function bit respond(longint unsigned cycle, output akm_lane_rsp_t rsp);
      int unsigned candidates[$];
      int unsigned index;
      lane_access access;
      lane_failure failure;
      bit err;
      rsp = '0;
      foreach (outstanding[i]) begin
        if (outstanding[i].due <= cycle && !(outstanding[i].write ? hold_writes : hold_reads)) begin
          candidates.push_back(i);
        end
      end
      if (candidates.size() == 0) return 1'b0;
      index  = candidates[pick(candidates.size())];
      access = outstanding[index];
      outstanding.delete(index);
      rsp.write = access.write;
      rsp.tag = access.tag;
      rsp.bias_dev = device_biased(access.line);
      if (access.write) begin
        err = fail_writes.exists(access.line) && fail_writes[access.line] != 0;
        if (err) begin
          fail_writes[access.line]--;
          total_err_writes++;
          lost_data[access.line] = access.data;
        end else begin
          mem[access.line] = access.data;
        end
        writes_done[access.line] = writes_done_of(access.line) + 1;
        writes_out--;
        rsp.data = random_data();
      end else if (access.bias_only) begin
        // The translation fails like the fill would
        err = fail_fill.exists(access.line) && fail_fill[access.line];
        rsp.data = random_data();
        if (err) total_err_fills++;
      end else begin
        err = (fail_fill.exists(access.line) && fail_fill[access.line]) ||
            (flaky.exists(access.line) && flaky[access.line] && chance(flaky_pct));
        rsp.data = err ? random_data() : read_mem(access.line);
        if (err) begin
          total_err_fills++;
          last_err_fill[access.line] = cycle;
        end
        fills_out[access.tenant]--;
      end
      rsp.err = err;
      tb_log::trace(access.line, $sformatf(
                    "lane answers %s tag %0d err %0b data %0128h",
                    access.write ? "write" : "read",
                    access.tag,
                    err,
                    rsp.data
                    ));
      if (err) begin
        failure = new();
        failure.write = access.write;
        failure.line = access.line;
        failure.tenant = access.tenant;
        failures.push_back(failure);
        tb_log::count(access.write ? "lane write errors" : "lane fill errors");
      end
      return 1'b1;
    endfunction
  endclass

  class snoop_item;
    line_t line;
    akm_dsnp_e opcode;
    longint unsigned due;
    bank_op wait_op;
  endclass

  class goack_item;
    line_t line;
    longint unsigned due;
  endclass

  // Host agent and host cache. The host keeps one request per line in flight, answers
  // snoops with its own state and data, sends GoAck after every GO, writes lines it holds
  // exclusive and drops clean lines silently.
  class host_model;
    ref_model model;
    int unsigned bank_id;
    longint unsigned cycle;

    host_state_e state[line_t];
    bank_op inflight[line_t];
    bit got_go[line_t];
    bit evicting[line_t];
    bit copy_live[line_t];
    int unsigned copy_version[line_t];
    data_t copy_data[line_t];
    bit ever_granted[line_t];
    bit snoop_open[line_t];
    bit goack_hold[line_t];
    // Lines whose snoop answer claims dirty data although the host holds them shared
    bit dirty_from_s[line_t];
    int unsigned inv_seen[line_t];
    int unsigned data_seen[line_t];
    goack_item goacks[$];
    snoop_item snoops[NUM_HOST_PORTS][$];
    bank_op outbox[$];
    int unsigned outstanding;
    int unsigned next_port;

    line_t lines[$];
    int unsigned req_pct;
    int unsigned mod_pct;
    int unsigned drop_pct;
    int unsigned goack_delay_max;
    int unsigned snoop_delay_max;
    int unsigned max_out;
    bit wrline_from_m;
    bit evict_on_inv;
    bit evict_on_snoop;
    int unsigned crossing_delay;
    longint unsigned answered_at[line_t];
    longint unsigned snooped_at[line_t];
    tenant_t tenant_lo;
    tenant_t tenant_hi;

    function new(ref_model model, int unsigned bank_id);
      this.model = model;
      this.bank_id = bank_id;
      goack_delay_max = 8;
      snoop_delay_max = 6;
      max_out = 16;
      crossing_delay = 12;
      tenant_lo = 4;
      tenant_hi = 5;
    endfunction

    function host_state_e state_of(line_t line);
      return state.exists(line) ? state[line] : HOST_I;
    endfunction

    function bit busy(line_t line);
      return inflight.exists(line);
    endfunction

    function bit flag(ref bit flags[line_t], input line_t line);
      return flags.exists(line) && flags[line];
    endfunction

    function int unsigned snoops_waiting();
      int unsigned total;
      total = 0;
      for (int p = 0; p < NUM_HOST_PORTS; p++) total += snoops[p].size();
      return total;
    endfunction

    function bit idle();
      return outstanding == 0 && goacks.size() == 0 && snoops_waiting() == 0 && outbox.size() == 0;
    endfunction

    // After a reset the host holds no line of the range and has nothing in flight
    function void reset();
      state.delete();
      inflight.delete();
      got_go.delete();
      evicting.delete();
      copy_live.delete();
      copy_version.delete();
      copy_data.delete();
      ever_granted.delete();
      snoop_open.delete();
      goack_hold.delete();
      dirty_from_s.delete();
      goacks.delete();
      for (int p = 0; p < NUM_HOST_PORTS; p++) snoops[p].delete();
      outbox.delete();
      outstanding = 0;
    endfunction

    // Lines the host holds in one snoop-filter set; every one of them needs an entry
    function int unsigned held_in_set(logic [BANK_SET_W-1:0] set);
      int unsigned total;
      total = 0;
      foreach (state[line]) begin
        if (state[line] != HOST_I && !flag(evicting, line) && bank_set_of(line) == set) total++;
      end
      return total;
    endfunction

    // Issue a request; the caller makes sure the host state allows it
    function bank_op request(akm_op_e kind, line_t line, tenant_t tenant, be_t be = '0,
                             data_t data = '0);
      bank_op op;
      host_state_e current;
      current = state_of(line);
      if (busy(line)) tb_log::error($sformatf("testbench: second host request to line %08h", line));
      op = new(kind, SRC_HOST, line, tenant, 0, be, data);
      case (kind)
        OP_H_DIRTYEVICT: begin
          op.be = FULL_BE;
          op.data = copy_data[line];
          evicting[line] = 1'b1;
        end
        OP_H_CLEANEVICT: evicting[line] = 1'b1;
        default: ;
      endcase
      // The host stops writing a line once it has a request in flight for it
      if (current == HOST_E || current == HOST_M) model.release_host(line);
      inflight[line] = op;
      outstanding++;
      outbox.push_back(op);
      tb_log::trace(line, $sformatf("host sends %s from %s", kind.name(), current.name()));
      tb_log::count({"host ", kind.name()});
      return op;
    endfunction

    function void modify(line_t line);
      data_t data;
      data = merge(copy_data[line], random_data(), chance(30) ? FULL_BE : random_be());
      copy_data[line] = data;
      model.host_write(line, data);
      copy_version[line] = model.newest(line);
      state[line] = HOST_M;
      tb_log::count("host line writes");
    endfunction

    function void drop(line_t line);
      if (state_of(line) == HOST_E) model.release_host(line);
      state[line] = HOST_I;
      copy_live[line] = 1'b0;
      tb_log::trace(line, "host drops its clean copy");
      tb_log::count("host silent drops");
    endfunction

    function void on_accept(bank_op op);
      if (op.op == OP_H_DIRTYEVICT || op.op == OP_H_CLEANEVICT) copy_live[op.line] = 1'b0;
    endfunction

    function void on_grant(akm_host_grant_t grant);
      bank_op op;
      line_t line;
      bit legal;
      int version;
      goack_item item;
      line = grant.line;
      if (bank_of(line) != bank_id[BANK_W-1:0]) begin
        tb_log::error($sformatf("grant %s for line %08h of another bank", grant.opcode.name(), line
                      ));
      end
      if (!busy(line) || flag(got_go, line)) begin
        tb_log::error(
            $sformatf(
            "grant %s for line %08h with no host request waiting", grant.opcode.name(), line));
        return;
      end
      op = inflight[line];
      tb_log::trace(line, $sformatf("host gets %s data %0128h", grant.opcode.name(), grant.data));
      if (!op.accepted) begin
        tb_log::error(
            $sformatf(
            "grant %s before its request was accepted: %s", grant.opcode.name(), op.describe()));
        return;
      end
      if (!op.resolved) begin
        tb_log::error($sformatf(
                      "grant %s while earlier requests still wait for host ownership: %s",
                      grant.opcode.name(),
                      op.describe()
                      ));
        return;
      end
      case (op.op)
        OP_H_RDSHARED: legal = grant.opcode == DRSP_GO_S || grant.opcode == DRSP_GO_ERR;
        OP_H_RDOWN: legal = grant.opcode == DRSP_GO_E || grant.opcode == DRSP_GO_ERR;
        OP_H_WRLINE: legal = grant.opcode == DRSP_CMP || grant.opcode == DRSP_GO_ERR;
        default: legal = grant.opcode == DRSP_CMP;
      endcase
      if (!legal) begin
        tb_log::error($sformatf(
                      "grant %s is not an answer to %s", grant.opcode.name(), op.describe()));
      end
      op.answered = 1'b1;
      op.answer_cycle = cycle;
      op.got_data = grant.data;
      op.got_err = grant.opcode == DRSP_GO_ERR;
      tb_log::count({"grant ", grant.opcode.name()});
      if (grant.opcode == DRSP_GO_S || grant.opcode == DRSP_GO_E) begin
        if (flag(snoop_open, line)) begin
          tb_log::error(
              $sformatf(
              "%s for line %08h while a snoop to it is unanswered", grant.opcode.name(), line));
        end
        version = -1;
        if (op.expect_err) begin
          tb_log::error($sformatf(
                        "%s where a fill error was expected: %s", grant.opcode.name(), op.describe()
                        ));
        end else if (grant.data != op.expected) begin
          tb_log::error($sformatf(
                        "%s data is not version %0d, the line as of the request, for %s%s:%s",
                        grant.opcode.name(),
                        op.version,
                        op.describe(),
                        model.whose(
                            grant.data
                        ),
                        data_diff(
                            grant.data, op.expected
                        )
                        ));
        end
        version = op.version;
        copy_version[line] = version < 0 ? 0 : version;
        copy_data[line] = grant.data;
        state[line] = grant.opcode == DRSP_GO_E ? HOST_E : HOST_S;
        copy_live[line] = 1'b1;
        ever_granted[line] = 1'b1;
        got_go[line] = 1'b1;
        if (held_in_set(bank_set_of(line)) > SF_WAYS) begin
          tb_log::error($sformatf(
                        "%s for line %08h leaves the host holding %0d lines of snoop-filter set %0d",
                        grant.opcode.name(),
                        line,
                        held_in_set(
                            bank_set_of(line)
                        ),
                        bank_set_of(
                            line
                        )
                        ));
        end
        item = new();
        item.line = line;
        item.due = cycle + $urandom_range(goack_delay_max);
        goacks.push_back(item);
        return;
      end
      if (grant.opcode == DRSP_GO_ERR) begin
        if (!op.expect_err) begin
          tb_log::error($sformatf("GO_ERR with no fill error expected: %s", op.describe()));
          if (op.op == OP_H_RDOWN) model.release_host(line);
        end
        // A RdOwn or WrLine from S that fails leaves the host without its copy
        if (op.op == OP_H_RDOWN || op.op == OP_H_WRLINE) begin
          state[line] = HOST_I;
          copy_live[line] = 1'b0;
        end
      end else begin
        if (op.op == OP_H_WRLINE && state_of(line) != HOST_I) begin
          tb_log::error($sformatf(
                        "Cmp for WrLine %08h while the host still holds the line %s",
                        line,
                        state_of(
                            line
                        ).name()
                        ));
        end
        if (op.op == OP_H_WRLINE) model.completed(line, op.version);
        state[line] = HOST_I;
        copy_live[line] = 1'b0;
        evicting[line] = 1'b0;
      end
      inflight.delete(line);
      outstanding--;
    endfunction

    function void on_snoop(akm_d2h_snp_t snoop);
      snoop_item item;
      line_t line;
      line = snoop.line;
      tb_log::count(snoop.opcode == DSNP_INV ? "snoop BISnpInv" : "snoop BISnpData");
      if (bank_of(line) != bank_id[BANK_W-1:0]) begin
        tb_log::error($sformatf("snoop for line %08h of another bank", line));
      end
      if (flag(got_go, line)) begin
        tb_log::error($sformatf(
                      "%s for line %08h between its GO and the GoAck", snoop.opcode.name(), line));
      end
      if (flag(snoop_open, line)) begin
        tb_log::error($sformatf("second snoop for line %08h while one is unanswered", line));
      end
      if (!flag(ever_granted, line)) begin
        tb_log::error($sformatf("snoop for line %08h, which the host was never granted", line));
      end
      if (snoop.opcode == DSNP_INV)
        inv_seen[line] = (inv_seen.exists(line) ? inv_seen[line] : 0) + 1;
      else data_seen[line] = (data_seen.exists(line) ? data_seen[line] : 0) + 1;
      snoop_open[line] = 1'b1;
      snooped_at[line] = cycle;
      tb_log::trace(line, $sformatf(
                    "host gets %s in state %s", snoop.opcode.name(), state_of(line).name()));
      if (busy(line)) tb_log::count({"snoop against a host ", inflight[line].op.name()});
      item = new();
      item.line = line;
      item.opcode = snoop.opcode;
      item.due = cycle + $urandom_range(snoop_delay_max);
      // Crossing: the host had decided to give the line up just before the snoop arrived
      if (evict_on_snoop && state_of(line) != HOST_I && !busy(line)) begin
        item.wait_op =
            request(state_of(line) == HOST_M ? OP_H_DIRTYEVICT : OP_H_CLEANEVICT, line, tenant_lo);
        item.due += crossing_delay;
        tb_log::count("eviction crossing a snoop");
      end
      // Crossing: the host had decided to evict just before the snoop arrived
      if (evict_on_inv && snoop.opcode == DSNP_INV && state_of(line) == HOST_M && !busy(line)) begin
        item.wait_op = request(OP_H_DIRTYEVICT, line, tenant_lo);
        item.due += crossing_delay;
        tb_log::count("DirtyEvict crossing a snoop");
      end
      snoops[host_port_of(line)].push_back(item);
    endfunction

    function bit next_goack(output line_t line);
      line = '0;
      foreach (goacks[i]) begin
        if (goacks[i].due <= cycle && !flag(goack_hold, goacks[i].line)) begin
          line = goacks[i].line;
          goacks.delete(i);
          got_go[line] = 1'b0;
          inflight.delete(line);
          outstanding--;
          tb_log::trace(line, "host sends GoAck");
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function bit next_answer(output akm_snoop_done_t done);
      snoop_item   item;
      host_state_e current;
      int unsigned port;
      done = '0;
      for (int i = 0; i < NUM_HOST_PORTS; i++) begin
        port = (next_port + i) % NUM_HOST_PORTS;
        if (snoops[port].size() == 0) continue;
        item = snoops[port][0];
        if (item.due > cycle) continue;
        if (item.wait_op != null && !item.wait_op.accepted) continue;
        void'(snoops[port].pop_front());
        next_port = port + 1;
        current = state_of(item.line);
        done.line = item.line;
        done.dirty = current == HOST_M || (current == HOST_S && flag(dirty_from_s, item.line));
        done.data = done.dirty ? copy_data[item.line] : random_data();
        done.state_shared = item.opcode == DSNP_DATA && current != HOST_I &&
            !flag(evicting, item.line) && chance(80);
        if (current == HOST_E || current == HOST_M) model.release_host(item.line);
        state[item.line] = done.state_shared ? HOST_S : HOST_I;
        if (!done.state_shared) copy_live[item.line] = 1'b0;
        snoop_open[item.line]  = 1'b0;
        answered_at[item.line] = cycle;
        tb_log::trace(item.line, $sformatf(
                      "host answers %s dirty %0b, now %s",
                      done.state_shared ? "RspS" : "RspI",
                      done.dirty,
                      state[item.line].name()
                      ));
        tb_log::count(done.dirty ? "snoop answers with data" : "snoop answers clean");
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Random host behaviour for one cycle
    function void make_traffic();
      line_t line;
      host_state_e current;
      int unsigned roll;
      tenant_t tenant;
      if (lines.size() == 0) return;

      if (mod_pct != 0 && chance(mod_pct)) begin
        line = lines[pick(lines.size())];
        current = state_of(line);
        if ((current == HOST_E || current == HOST_M) && !busy(line)) modify(line);
      end

      if (drop_pct != 0 && chance(drop_pct)) begin
        line = lines[pick(lines.size())];
        current = state_of(line);
        if ((current == HOST_S || current == HOST_E) && !busy(line)) drop(line);
      end

      if (req_pct == 0 || !chance(req_pct) || outstanding >= max_out) return;
      line = lines[pick(lines.size())];
      if (busy(line)) return;
      current = state_of(line);
      roll = $urandom_range(99);
      tenant = tenant_t'($urandom_range(tenant_hi, tenant_lo));
      case (current)
        HOST_I: begin
          if (roll < 40) void'(request(OP_H_RDSHARED, line, tenant));
          else if (roll < 80) void'(request(OP_H_RDOWN, line, tenant));
          else
            void'(request(
                OP_H_WRLINE, line, tenant, chance(30) ? FULL_BE : random_be(), random_data()
            ));
        end
        HOST_S: begin
          if (roll < 45) void'(request(OP_H_RDOWN, line, tenant));
          else if (roll < 80) void'(request(OP_H_CLEANEVICT, line, tenant));
          else void'(request(OP_H_WRLINE, line, tenant, random_be(), random_data()));
        end
        HOST_E: begin
          if (roll < 60) void'(request(OP_H_CLEANEVICT, line, tenant));
        end
        default: begin
          if (wrline_from_m && roll < 25) begin
            void'(request(OP_H_WRLINE, line, tenant, random_be(), random_data()));
          end else begin
            void'(request(OP_H_DIRTYEVICT, line, tenant));
          end
        end
      endcase
    endfunction
  endclass

  `include "tb_bank_env.svh"
  `include "tb_bank_tests.svh"
  `include "tb_bank_tests_host.svh"
  `include "tb_bank_tests_buffer.svh"
  `include "tb_bank_tests_flip.svh"
  `include "tb_bank_tests_order.svh"
  `include "tb_bank_tests_corner.svh"
  `include "tb_bank_tests_fair.svh"
  `include "tb_bank_tests_park.svh"
  `include "tb_bank_tests_scrub.svh"
  `include "tb_bank_tests_wbfair.svh"
  `include "tb_bank_tests_hold.svh"
  `include "tb_bank_tests_flush.svh"

endpackage
