// Host model: its own cache, the host obligations, credits and start-up

typedef enum int {
  HOST_I,
  HOST_S,
  HOST_E,
  HOST_M
} tb_host_state_e;

class tb_host_req;
  akm_hreq_e op;
  line_t line;
  logic [TENANT_W-1:0] tenant;
  line_data_t data;
  line_mask_t be;
  int unsigned goack_delay;
  cycle_t sent;
  cycle_t granted;
  tb_write_rec rec;
  tb_read_rec read;
  bit is_sent;
  bit data_sent;
  bit got_go;
  bit got_err;
  bit complete;
  bit from_shared;

  function new(akm_hreq_e op, line_t line);
    this.op = op;
    this.line = line;
    this.sent = NEVER;
    this.granted = NEVER;
  endfunction
endclass

class tb_host_line;
  tb_host_state_e state;
  line_data_t data;
  cycle_t own_since;
  tb_host_req req;
  bit evicting;

  function new();
    state = HOST_I;
    own_since = NEVER;
  endfunction
endclass

class tb_host_msg;
  logic [1:0] opcode;
  bit dirty;
  line_t line;
  line_data_t data;
  cycle_t due;
endclass

localparam int CH_RSP = 0;
localparam int CH_DAT = 1;
localparam int CH_SNP = 2;

class tb_host_port;
  virtual tb_host_if vif;
  int index;
  bit link_seen;
  bit ready;
  cycle_t ready_at;
  int unsigned req_credits;
  int unsigned wdat_credits;
  int unsigned requests_sent;
  tb_host_req req_queue[$];
  tb_host_req data_queue[$];
  tb_host_msg snoop_answers[$];
  tb_host_msg snoop_data[$];
  tb_host_msg goacks[$];
  cycle_t credit_due[3][$];
  cycle_t pulses[3][$];
  int unsigned given[3];
  int unsigned usable[3];
  int unsigned used[3];

  function new(virtual tb_host_if vif, int index);
    this.vif   = vif;
    this.index = index;
  endfunction

  // Drive the port only here, through the member vif. Verilator 5.052 defers a nonblocking
  // write through a vif held in a local or an argument, and with both ports driven from one
  // function port 0 kept its random initial values.
  function void drive_idle();
    drive_ready(0);
    drive_req(0, '0, '0, '0);
    drive_rsp(0, '0, 0, '0);
    drive_dat(0, 0, '0, '0, '0);
    drive_credits(0, 0, 0);
  endfunction

  function void drive_ready(bit value);
    vif.host_ready <= value;
  endfunction

  function void drive_req(bit valid, logic [2:0] opcode, line_t line, logic [TENANT_W-1:0] tenant);
    vif.rx_req_valid  <= valid;
    vif.rx_req_opcode <= opcode;
    vif.rx_req_line   <= line;
    vif.rx_req_tenant <= tenant;
  endfunction

  function void drive_rsp(bit valid, logic [1:0] opcode, bit dirty, line_t line);
    vif.rx_rsp_valid  <= valid;
    vif.rx_rsp_opcode <= opcode;
    vif.rx_rsp_dirty  <= dirty;
    vif.rx_rsp_line   <= line;
  endfunction

  function void drive_dat(bit valid, bit kind, line_t line, line_mask_t be, line_data_t data);
    vif.rx_dat_valid <= valid;
    vif.rx_dat_kind  <= kind;
    vif.rx_dat_line  <= line;
    vif.rx_dat_be    <= be;
    vif.rx_dat_data  <= data;
  endfunction

  function void drive_credits(bit rsp, bit dat, bit snp);
    vif.tx_rsp_credit <= rsp;
    vif.tx_dat_credit <= dat;
    vif.tx_snp_credit <= snp;
  endfunction

  function void clear();
    link_seen = 0;
    ready = 0;
    ready_at = NEVER;
    req_credits = 0;
    wdat_credits = 0;
    requests_sent = 0;
    req_queue.delete();
    data_queue.delete();
    snoop_answers.delete();
    snoop_data.delete();
    goacks.delete();
    foreach (credit_due[ch]) credit_due[ch].delete();
    foreach (pulses[ch]) pulses[ch].delete();
    given  = '{0, 0, 0};
    usable = '{0, 0, 0};
    used   = '{0, 0, 0};
  endfunction
endclass

class tb_host_agent;
  tb_ctx ctx;
  tb_host_port ports[NUM_HOST_PORTS];
  tb_host_line cache[line_t];
  tb_addr_set addr_set;

  // Knobs
  bit enabled;
  int unsigned request_percent = 20;
  int unsigned store_percent = 10;
  int unsigned send_percent = 80;
  int unsigned data_percent = 80;
  int unsigned goack_delay_max = 4;
  int unsigned credit_delay_max = 6;
  int unsigned initial_credits[3] = '{8, 8, 8};
  int unsigned ready_delay = 5;
  int unsigned port_ready_delay[NUM_HOST_PORTS];
  int unsigned max_queue = 6;
  int unsigned load_percent = 10;
  bit trace;

  // Environment self-check: the copy read by this load (counted from 1) gets a bit flipped
  int unsigned corrupt_load = 0;

  // Counts
  int unsigned grants;
  int unsigned snoops;
  int unsigned requests;
  int unsigned loads;

  function new(virtual tb_host_if vif0, virtual tb_host_if vif1, tb_ctx ctx);
    this.ctx = ctx;
    ports[0] = new(vif0, 0);
    ports[1] = new(vif1, 1);
    foreach (ports[p]) begin
      ports[p].clear();
      ports[p].drive_idle();
    end
  endfunction

  function tb_host_line line_of_cache(line_t line);
    if (!cache.exists(line)) cache[line] = new();
    return cache[line];
  endfunction

  // Every held line and request is dropped with a reset
  function void reset();
    foreach (cache[line]) begin
      if (cache[line].req != null) cache[line].req.complete = 1;
    end
    cache.delete();
    foreach (ports[p]) ports[p].clear();
    ctx.bias.host_reset();
  endfunction

  function bit idle();
    foreach (cache[line]) if (cache[line].req != null) return 0;
    foreach (ports[p]) begin
      if (ports[p].snoop_answers.size() != 0 || ports[p].snoop_data.size() != 0) return 0;
    end
    return 1;
  endfunction

  function bit ready_all();
    foreach (ports[p]) if (!ports[p].ready) return 0;
    return 1;
  endfunction

  // First cycle of exclusive ownership still held, or NEVER
  function cycle_t exclusive_since(line_t line);
    if (!cache.exists(line)) return NEVER;
    if (cache[line].state != HOST_E && cache[line].state != HOST_M) return NEVER;
    if (cache[line].evicting) return NEVER;
    return cache[line].own_since;
  endfunction

  function tb_host_state_e state_of(line_t line);
    return cache.exists(line) ? cache[line].state : HOST_I;
  endfunction

  // Directed requests
  function tb_host_req request(akm_hreq_e op, line_t line, logic [TENANT_W-1:0] tenant,
                               line_data_t data, line_mask_t be, int unsigned goack_delay);
    tb_host_line entry = line_of_cache(line);
    tb_host_req  req = new(op, line);
    if (entry.req != null) begin
      tb_log::error($sformatf("host test asked for a second request on line %h", line));
      return req;
    end
    req.tenant = tenant;
    req.data = data;
    req.be = be;
    req.goack_delay = goack_delay;
    entry.req = req;
    ports[host_port_of(line)].req_queue.push_back(req);
    return req;
  endfunction

  function void store(line_t line, line_data_t data, line_mask_t mask, cycle_t now);
    tb_host_line entry = line_of_cache(line);
    if (entry.state != HOST_E && entry.state != HOST_M || entry.evicting) begin
      tb_log::error($sformatf("host test stored to line %h it does not own", line));
      return;
    end
    for (int b = 0; b < LINE_BYTES; b++) if (mask[b]) entry.data[b*8+:8] = data[b*8+:8];
    entry.state = HOST_M;
    ctx.model.instant_write(line, mask, data, now);
    tb_log::count("host_store");
  endfunction

  // Every message and credit on one port at this edge, for debugging
  function void show(tb_host_port port, cycle_t now);
    virtual tb_host_if vif = port.vif;
    string text = "";
    if (vif.rx_req_valid)
      text = {text, $sformatf(" req %0d line %h", vif.rx_req_opcode, vif.rx_req_line)};
    if (vif.rx_rsp_valid) begin
      text = {
        text,
        $sformatf(
            " rsp %0d dirty %0d line %h", vif.rx_rsp_opcode, vif.rx_rsp_dirty, vif.rx_rsp_line
        )
      };
    end
    if (vif.rx_dat_valid)
      text = {text, $sformatf(" dat kind %0d line %h", vif.rx_dat_kind, vif.rx_dat_line)};
    if (vif.rx_req_credit) text = {text, " req_credit"};
    if (vif.rx_dat_credit) text = {text, " dat_credit"};
    if (vif.tx_rsp_valid)
      text = {text, $sformatf(" TX rsp %0d line %h", vif.tx_rsp_opcode, vif.tx_rsp_line)};
    if (vif.tx_dat_valid) text = {text, $sformatf(" TX dat line %h", vif.tx_dat_line)};
    if (vif.tx_snp_valid)
      text = {text, $sformatf(" TX snp %0d line %h", vif.tx_snp_opcode, vif.tx_snp_line)};
    if (vif.link_up && !port.link_seen) text = {text, " link_up"};
    if (text != "") $display("host%0d %0d:%s", port.index, now, text);
  endfunction

  // A load from the host's own copy must match the model like any read
  function void load(line_t line, cycle_t now);
    tb_host_line entry = line_of_cache(line);
    tb_read_rec  read;
    if (entry.state == HOST_I || entry.evicting) return;
    loads++;
    if (loads == corrupt_load) begin
      entry.data[0] = ~entry.data[0];
      $display("selfcheck: host copy of line %h changed before load %0d", line, loads);
    end
    read = ctx.model.read_begin(line, now);
    void'(ctx.model.read_end(
        read, now, entry.data, 1, $sformatf("host load (%s)", entry.state.name())
    ));
    tb_log::count("host_load");
  endfunction

  function void drop(line_t line);
    tb_host_line entry = line_of_cache(line);
    if (entry.state == HOST_M || entry.req != null) begin
      tb_log::error($sformatf("host test dropped line %h that is dirty or busy", line));
      return;
    end
    entry.state = HOST_I;
    entry.own_since = NEVER;
    tb_log::count("host_silent_drop");
  endfunction

  function void tick(cycle_t now, bit rst_n);
    if (!rst_n) begin
      reset();
      foreach (ports[p]) ports[p].drive_idle();
      foreach (ctx.ready_edge[p]) ctx.ready_edge[p] = NEVER;
      return;
    end
    foreach (ports[p]) sample (ports[p], now);
    if (enabled) generate_random(now);
    foreach (ports[p]) drive(ports[p], now);
  endfunction

  function void sample (tb_host_port port, cycle_t now);
    virtual tb_host_if vif = port.vif;
    if (trace) show(port, now);

    // A pulse driven after edge T is seen at T+1, so a message sampled at T+2 may use it
    foreach (port.pulses[ch]) begin
      while (port.pulses[ch].size() > 0 && port.pulses[ch][0] + 2 <= now) begin
        void'(port.pulses[ch].pop_front());
        port.usable[ch]++;
      end
    end

    // Credits from the block
    if (vif.rx_req_credit || vif.rx_dat_credit) begin
      tb_log::check(ctx.traffic_allowed(now), $sformatf(
                    "host port %0d: credit before both host ports were ready", port.index));
    end
    if (vif.rx_req_credit) begin
      port.req_credits++;
      tb_log::check(port.req_credits <= HOST_REQ_CREDITS, $sformatf(
                    "host port %0d: more than %0d request credits (%0d sent so far)",
                    port.index,
                    HOST_REQ_CREDITS,
                    port.requests_sent
                    ));
    end
    if (vif.rx_dat_credit) begin
      port.wdat_credits++;
      tb_log::check(port.wdat_credits <= HOST_WDATA_CREDITS, $sformatf(
                    "host port %0d: more than %0d data credits", port.index, HOST_WDATA_CREDITS));
    end

    // Snoops first: the block cannot have meant a snoop to pass its own grant
    if (vif.tx_snp_valid) begin
      use_credit(port, CH_SNP, now);
      snoop(port, akm_dsnp_e'(vif.tx_snp_opcode), vif.tx_snp_line, now);
    end
    if (vif.tx_rsp_valid) begin
      use_credit(port, CH_RSP, now);
      if (vif.tx_dat_valid) use_credit(port, CH_DAT, now);
      response(port, akm_drsp_e'(vif.tx_rsp_opcode), vif.tx_rsp_line, vif.tx_dat_valid,
               vif.tx_dat_line, vif.tx_dat_data, now);
    end else if (vif.tx_dat_valid) begin
      use_credit(port, CH_DAT, now);
      tb_log::error($sformatf(
                    "host port %0d: data beat for line %h without a GO", port.index, vif.tx_dat_line
                    ));
    end

    // Start-up
    if (!port.link_seen && vif.link_up) begin
      port.link_seen = 1;
      port.ready_at  = now + ready_delay + port_ready_delay[port.index];
      foreach (port.credit_due[ch]) begin
        for (int i = 0; i < initial_credits[ch]; i++) port.credit_due[ch].push_back(now);
      end
    end
  endfunction

  function void use_credit(tb_host_port port, int ch, cycle_t now);
    port.used[ch]++;
    tb_log::check(port.used[ch] <= port.usable[ch], $sformatf(
                  "host port %0d: channel %0d message without a usable credit (%0d used, %0d usable, %0d pulsed)",
                  port.index,
                  ch,
                  port.used[ch],
                  port.usable[ch],
                  port.given[ch]
                  ));
    port.credit_due[ch].push_back(now + pick(credit_delay_max + 1));
  endfunction

  function void snoop(tb_host_port port, akm_dsnp_e op, line_t line, cycle_t now);
    tb_host_line entry = line_of_cache(line);
    tb_host_msg answer = new();
    bit dirty = entry.state == HOST_M;
    snoops++;
    tb_log::count(op == DSNP_INV ? "snoop_inv" : "snoop_data");
    tb_log::check(host_port_of(line) == port.index, $sformatf(
                  "snoop for line %h on host port %0d", line, port.index));
    tb_log::check(ctx.bias.snoop_allowed(line), $sformatf(
                  "snoop for line %h of a device-biased page with no flip to device bias asked", line));

    // Crossings the tests aim for
    if (entry.req != null && entry.req.is_sent && !entry.req.complete) begin
      case (entry.req.op)
        HREQ_DIRTYEVICT: tb_log::count("cross_snoop_dirty_evict");
        HREQ_CLEANEVICT: tb_log::count("cross_snoop_clean_evict");
        HREQ_RDOWN:
        tb_log::count(
            entry.req.from_shared ? "cross_snoop_rdown_from_s" : "cross_snoop_read_pending");
        HREQ_RDSHARED: tb_log::count("cross_snoop_read_pending");
        HREQ_WRLINE: tb_log::count("cross_snoop_wrline");
        default: ;
      endcase
      if (entry.req.got_go) begin
        tb_log::error($sformatf("snoop for line %h between its GO and GoAck", line));
      end
    end

    answer.line  = line;
    answer.dirty = dirty;
    answer.data  = entry.data;
    answer.due   = now;
    if (dirty && chance(30)) begin
      tb_host_msg early = new();
      early.line = line;
      early.data = entry.data;
      early.due  = now;
      answer.due = now + 1 + pick(2);
      port.snoop_data.push_back(early);
      tb_log::count("snoop_data_first");
    end else if (dirty) begin
      tb_host_msg late = new();
      late.line = line;
      late.data = entry.data;
      late.due  = now + pick(3);
      port.snoop_data.push_back(late);
    end
    if (op == DSNP_INV || entry.evicting || entry.state == HOST_I || chance(30)) begin
      answer.opcode = HRSP_RSPI;
      entry.state   = HOST_I;
    end else begin
      answer.opcode = HRSP_RSPS;
      entry.state   = HOST_S;
    end
    entry.own_since = NEVER;
    if (dirty) tb_log::count("snoop_dirty_answer");
    port.snoop_answers.push_back(answer);
  endfunction

  function void response(tb_host_port port, akm_drsp_e op, line_t line, bit data_valid,
                         line_t data_line, line_data_t data, cycle_t now);
    tb_host_line entry = line_of_cache(line);
    tb_host_req req = entry.req;
    string text = $sformatf("host port %0d %s line %h", port.index, op.name(), line);
    tb_log::check(host_port_of(line) == port.index, {text, ": wrong host port"});
    if (req == null || !req.is_sent || req.got_go) begin
      tb_log::error({text, ": no request waiting for it"});
      return;
    end
    case (op)
      DRSP_GO_S, DRSP_GO_E: begin
        bit want_shared = req.op == HREQ_RDSHARED;
        tb_log::check(req.op == HREQ_RDSHARED || req.op == HREQ_RDOWN, $sformatf(
                      "%s: answers a %s", text, req.op.name()));
        tb_log::check(want_shared == (op == DRSP_GO_S), $sformatf(
                      "%s: answers a %s", text, req.op.name()));
        tb_log::check(data_valid && data_line == line, $sformatf(
                      "%s: data beat missing or for line %h", text, data_line));
        void'(ctx.model.read_end(req.read, now, data, 1, text));
        ctx.bias.host_answered(req.op, line, 1, now, text);
        entry.data = data;
        entry.state = op == DRSP_GO_S ? HOST_S : HOST_E;
        entry.own_since = op == DRSP_GO_E ? now : NEVER;
        req.got_go = 1;
        req.granted = now;
        grants++;
        begin
          tb_host_msg ack = new();
          ack.opcode = HRSP_GOACK;
          ack.line = line;
          ack.due = now + req.goack_delay;
          port.goacks.push_back(ack);
        end
      end
      DRSP_CMP: begin
        tb_log::check(
            req.op == HREQ_WRLINE || req.op == HREQ_DIRTYEVICT || req.op == HREQ_CLEANEVICT,
            $sformatf("%s: answers a %s", text, req.op.name()));
        tb_log::check(!data_valid, {text, ": carries a data beat"});
        if (req.op == HREQ_WRLINE) begin
          tb_log::check(req.data_sent, {text, ": Cmp before the WrLine data was sent"});
          tb_log::check(entry.state == HOST_I, {text, ": host copy was not back-invalidated"});
          ctx.model.write_end(req.rec, now);
          ctx.bias.host_answered(req.op, line, 1, now, text);
        end
        if (req.op == HREQ_DIRTYEVICT) begin
          tb_log::check(req.data_sent, {text, ": Cmp before the DirtyEvict data was sent"});
        end
        entry.state = HOST_I;
        entry.own_since = NEVER;
        entry.evicting = 0;
        finish(entry);
      end
      DRSP_GO_ERR: begin
        bit failed_write = req.op == HREQ_WRLINE && ctx.fill_may_fail(line);
        tb_log::check(!data_valid, {text, ": carries a data beat"});
        tb_log::check((req.op == HREQ_RDSHARED || req.op == HREQ_RDOWN || failed_write)
                      && ctx.fill_may_fail(line), $sformatf("%s: answers a %s", text, req.op.name()));
        void'(ctx.model.read_end(req.read, now, data, 0, ""));
        ctx.bias.host_answered(req.op, line, 0, now, text);

        // A WrLine that ends with GO_ERR writes none of its bytes
        if (failed_write) begin
          ctx.model.write_cancel(req.rec);
          tb_log::count("host_wrline_go_err");
        end
        req.got_err = 1;
        entry.state = HOST_I;
        entry.own_since = NEVER;
        tb_log::count("host_go_err");
        finish(entry);
      end
      default: ;
    endcase
  endfunction

  function void finish(tb_host_line entry);
    entry.req.complete = 1;
    entry.req = null;
  endfunction

  // A request may leave only if the line state still allows it
  function bit still_valid(tb_host_req req);
    tb_host_line entry = line_of_cache(req.line);
    case (req.op)
      HREQ_RDSHARED: return entry.state == HOST_I;
      HREQ_RDOWN: return entry.state == HOST_I || entry.state == HOST_S;
      HREQ_WRLINE: return entry.state == HOST_I || entry.state == HOST_S;
      HREQ_DIRTYEVICT: return entry.state == HOST_M;
      HREQ_CLEANEVICT: return entry.state == HOST_S || entry.state == HOST_E;
      default: return 0;
    endcase
  endfunction

  function void send_request(tb_host_port port, tb_host_req req, cycle_t now);
    tb_host_line entry = line_of_cache(req.line);
    req.sent = now + 1;
    req.is_sent = 1;
    req.from_shared = entry.state == HOST_S;
    requests++;
    tb_log::count({"host_", req.op.name()});
    ctx.bias.host_sent(req.op, req.line, req.tenant, req.sent);
    case (req.op)
      HREQ_RDSHARED, HREQ_RDOWN: req.read = ctx.model.read_begin(req.line, req.sent);
      HREQ_WRLINE: begin
        req.rec = ctx.model.write_begin(req.line, req.be, req.data, req.sent, -1, 0, -1, 0);
        port.data_queue.push_back(req);
      end
      HREQ_DIRTYEVICT: begin
        req.data = entry.data;
        req.be = '1;
        entry.evicting = 1;
        entry.own_since = NEVER;
        port.data_queue.push_back(req);
      end
      HREQ_CLEANEVICT: begin
        entry.state = HOST_I;
        entry.own_since = NEVER;
      end
      default: ;
    endcase
    port.drive_req(1, 3'(req.op), req.line, req.tenant);
  endfunction

  function void drive(tb_host_port port, cycle_t now);
    bit sent = 0;
    bit pulse[3];

    // Start-up
    if (port.link_seen && !port.ready && now >= port.ready_at) begin
      port.ready = 1;
      ctx.ready_edge[port.index] = now + 1;
    end
    port.drive_ready(port.ready);

    // Credits to the block, one pulse per channel per cycle
    for (int ch = 0; ch < 3; ch++) begin
      pulse[ch] = 0;
      foreach (port.credit_due[ch][i]) begin
        if (port.credit_due[ch][i] <= now) begin
          port.credit_due[ch].delete(i);
          port.given[ch]++;
          port.pulses[ch].push_back(now);
          pulse[ch] = 1;
          break;
        end
      end
    end
    port.drive_credits(pulse[CH_RSP], pulse[CH_DAT], pulse[CH_SNP]);

    // Responses: snoop answers at once, GoAcks when due
    if (port.snoop_answers.size() > 0 && port.snoop_answers[0].due <= now) begin
      tb_host_msg answer = port.snoop_answers.pop_front();
      port.drive_rsp(1, answer.opcode, answer.dirty, answer.line);
    end else if (port.goacks.size() > 0 && port.goacks[0].due <= now) begin
      tb_host_msg ack = port.goacks.pop_front();
      port.drive_rsp(1, HRSP_GOACK, 0, ack.line);
      if (cache.exists(ack.line) && cache[ack.line].req != null) finish(cache[ack.line]);
    end else begin
      port.drive_rsp(0, '0, 0, '0);
    end

    // Data: snoop data needs no credit and goes first
    if (port.snoop_data.size() > 0 && port.snoop_data[0].due <= now) begin
      tb_host_msg item = port.snoop_data.pop_front();
      port.drive_dat(1, HDAT_SNOOP, item.line, '1, item.data);
    end else if (port.data_queue.size() > 0 && port.wdat_credits > 0
                 && port.data_queue[0].sent <= now && chance(
            data_percent
        )) begin
      tb_host_req req = port.data_queue.pop_front();
      port.wdat_credits--;
      req.data_sent = 1;
      port.drive_dat(1, HDAT_WRITE, req.line, req.be, req.data);
    end else begin
      port.drive_dat(0, 0, '0, '0, '0);
    end

    // Requests
    while (port.ready && port.req_queue.size() > 0 && !still_valid(
        port.req_queue[0]
    )) begin
      tb_host_req  req = port.req_queue.pop_front();
      tb_host_line entry = line_of_cache(req.line);
      req.complete = 1;
      entry.req = null;
      tb_log::count("host_request_withdrawn");
    end
    if (port.ready && port.req_queue.size() > 0 && port.req_credits > 0 && chance(
            send_percent
        )) begin
      port.req_credits--;
      port.requests_sent++;
      send_request(port, port.req_queue.pop_front(), now);
      sent = 1;
    end
    if (!sent) port.drive_req(0, '0, '0, '0);
  endfunction

  // Random requests, stores and silent drops over the address set
  function void generate_random(cycle_t now);
    line_t line;
    tb_host_line entry;
    if (addr_set == null || addr_set.lines.size() == 0) return;
    if (!ready_all()) return;
    line = addr_set.pick_line();
    entry = line_of_cache(line);
    if (entry.state != HOST_I && chance(load_percent)) load(line, now);
    if (entry.req != null) return;
    if ((entry.state == HOST_E || entry.state == HOST_M) && !entry.evicting && chance(
            store_percent
        )) begin
      line_mask_t mask = chance(50) ? '1 : random_mask();
      store(line, random_line(), mask, now);
      return;
    end
    if (!chance(request_percent)) return;
    if (ports[host_port_of(line)].req_queue.size() >= max_queue) return;
    case (entry.state)
      HOST_I: begin
        int unsigned kind = pick(100);
        if (kind < 35) void'(random_request(HREQ_RDSHARED, line));
        else if (kind < 70) void'(random_request(HREQ_RDOWN, line));
        else void'(random_request(HREQ_WRLINE, line));
      end
      HOST_S: begin
        int unsigned kind = pick(100);
        if (kind < 30) void'(random_request(HREQ_RDOWN, line));
        else if (kind < 55) void'(random_request(HREQ_CLEANEVICT, line));
        else if (kind < 75) drop(line);
        else void'(random_request(HREQ_WRLINE, line));
      end
      HOST_E: begin
        if (chance(50)) void'(random_request(HREQ_CLEANEVICT, line));
        else drop(line);
      end
      default: void'(random_request(HREQ_DIRTYEVICT, line));
    endcase
  endfunction

  function tb_host_req random_request(akm_hreq_e op, line_t line);
    line_mask_t be = chance(50) ? '1 : random_mask();
    return request(
        op, line, TENANT_W'(pick(NUM_TENANTS)), random_line(), be, pick(goack_delay_max + 1)
    );
  endfunction
endclass
