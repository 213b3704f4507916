// Device-side AXI4 master agent with per-ID order and data checks

class tb_axi_txn;
  static longint next_uid;
  longint uid;
  bit write;
  int port;
  logic [AXI_ID_W-1:0] id;
  logic [AXI_ADDR_W-1:0] addr;
  int unsigned len;
  int unsigned size;
  logic [1:0] burst;
  logic [AXI_USER_W-1:0] user;
  bit lock;
  bit decerr;
  tb_beat_t beats[$];
  line_data_t wdata[$];
  line_mask_t wstrb[$];
  tb_write_rec recs[$];
  tb_read_rec reads[$];
  cycle_t issue;
  cycle_t finish;
  bit issued;
  bit done;
  int unsigned beats_seen;
  int unsigned w_sent;
  logic [1:0] resp[$];
  line_data_t rdata[$];

  function new();
    uid = next_uid++;
  endfunction

  function void describe(output string text);
    text = $sformatf(
        "port %0d %s id %0d addr %h len %0d size %0d burst %0d user %0d",
        port,
        write ? "write" : "read",
        id,
        addr,
        len,
        size,
        burst,
        user
    );
  endfunction
endclass

class tb_axi_master;
  virtual tb_axi_if vif;
  tb_ctx ctx;
  int port;
  tb_addr_set addr_set;

  // Random traffic knobs
  bit enabled;
  int unsigned read_percent = 30;
  int unsigned write_percent = 30;
  int unsigned max_reads = 8;
  int unsigned max_writes = 8;
  int unsigned id_count = 4;
  int unsigned valid_percent = 80;
  int unsigned rready_percent = 70;
  int unsigned bready_percent = 70;
  int unsigned decerr_percent = 0;
  int unsigned tenant = 0;
  bit random_tenant = 1;
  bit single_lines;
  bit full_writes;
  bit stray_strobes = 1;

  // Environment self-check: withdraw one stalled AR, which the port checker must flag
  bit withdraw_stalled_ar;

  // Queues
  tb_axi_txn ar_queue[$];
  tb_axi_txn aw_queue[$];
  tb_axi_txn w_queue[$];
  tb_axi_txn reads_out[int][$];
  tb_axi_txn writes_out[int][$];
  int unsigned reads_open;
  int unsigned writes_open;
  bit ar_shown;
  bit aw_shown;
  bit w_shown;

  // Counts
  int unsigned read_beats;
  int unsigned write_beats;
  int unsigned bursts_done;
  cycle_t first_ar_accept;

  function new(virtual tb_axi_if vif, tb_ctx ctx, int port);
    this.vif = vif;
    this.ctx = ctx;
    this.port = port;
    first_ar_accept = NEVER;
    drive_idle();
  endfunction

  function void drive_idle();
    vif.awvalid <= 1'b0;
    vif.awid <= '0;
    vif.awaddr <= '0;
    vif.awlen <= '0;
    vif.awsize <= '0;
    vif.awburst <= '0;
    vif.awlock <= 1'b0;
    vif.awuser <= '0;
    vif.wvalid <= 1'b0;
    vif.wdata <= '0;
    vif.wstrb <= '0;
    vif.wlast <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.arid <= '0;
    vif.araddr <= '0;
    vif.arlen <= '0;
    vif.arsize <= '0;
    vif.arburst <= '0;
    vif.arlock <= 1'b0;
    vif.aruser <= '0;
    vif.rready <= 1'b0;
    vif.bready <= 1'b0;
  endfunction

  // Outstanding work is lost with a reset
  function void reset();
    foreach (ar_queue[i]) ar_queue[i].done = 1;
    foreach (aw_queue[i]) aw_queue[i].done = 1;
    foreach (reads_out[id]) foreach (reads_out[id][i]) reads_out[id][i].done = 1;
    foreach (writes_out[id]) foreach (writes_out[id][i]) writes_out[id][i].done = 1;
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    reads_out.delete();
    writes_out.delete();
    reads_open = 0;
    writes_open = 0;
    ar_shown = 0;
    aw_shown = 0;
    w_shown = 0;
  endfunction

  function bit idle();
    return ar_queue.size() == 0 && aw_queue.size() == 0 && reads_open == 0 && writes_open == 0;
  endfunction

  // Directed requests
  function tb_axi_txn read(logic [AXI_ADDR_W-1:0] addr, int unsigned len, int unsigned size,
                           logic [1:0] burst, logic [AXI_ID_W-1:0] id, logic [AXI_USER_W-1:0] user);
    tb_axi_txn txn = build(0, addr, len, size, burst, id, user);
    ar_queue.push_back(txn);
    return txn;
  endfunction

  function tb_axi_txn write(logic [AXI_ADDR_W-1:0] addr, int unsigned len, int unsigned size,
                            logic [1:0] burst, logic [AXI_ID_W-1:0] id, logic [AXI_USER_W-1:0] user,
                            line_data_t data[$], line_mask_t strb[$]);
    tb_axi_txn txn = build(1, addr, len, size, burst, id, user);
    txn.wdata = data;
    txn.wstrb = strb;
    aw_queue.push_back(txn);
    return txn;
  endfunction

  function tb_axi_txn read_line(line_t line, logic [AXI_ID_W-1:0] id, logic [AXI_USER_W-1:0] user);
    return read({2'b00, line, 6'd0}, 0, 6, AXI_BURST_INCR, id, user);
  endfunction

  function tb_axi_txn write_line(line_t line, line_data_t data, line_mask_t strb,
                                 logic [AXI_ID_W-1:0] id, logic [AXI_USER_W-1:0] user);
    line_data_t data_list[$];
    line_mask_t strb_list[$];
    data_list.push_back(data);
    strb_list.push_back(strb);
    return write({2'b00, line, 6'd0}, 0, 6, AXI_BURST_INCR, id, user, data_list, strb_list);
  endfunction

  function tb_axi_txn build(bit write, logic [AXI_ADDR_W-1:0] addr, int unsigned len,
                            int unsigned size, logic [1:0] burst, logic [AXI_ID_W-1:0] id,
                            logic [AXI_USER_W-1:0] user);
    tb_axi_txn txn = new();
    txn.write = write;
    txn.port = port;
    txn.addr = addr;
    txn.len = len;
    txn.size = size;
    txn.burst = burst;
    txn.id = id;
    txn.user = user;
    txn.decerr = addr >= RANGE_BYTES;
    burst_beats(addr, len, size, burst, txn.beats);
    return txn;
  endfunction

  // One random burst from the address set
  function tb_axi_txn random_txn(bit write);
    line_t line = addr_set.pick_line();
    logic [AXI_ADDR_W-1:0] addr = {2'b00, line, 6'd0};
    int unsigned size = 6;
    int unsigned len = 0;
    logic [1:0] burst = AXI_BURST_INCR;
    int unsigned nbytes;
    tb_axi_txn txn;
    if (chance(decerr_percent)) addr[AXI_ADDR_W-1:FLAT_ADDR_W] = 2'(1 + pick(3));
    if (!single_lines) begin
      int unsigned kind = pick(100);
      burst  = kind < 50 ? AXI_BURST_INCR : (kind < 75 ? AXI_BURST_WRAP : AXI_BURST_FIXED);
      size   = chance(60) ? 6 : pick(6);
      nbytes = 1 << size;
      if (burst == AXI_BURST_WRAP || chance(70)) addr[5:0] = 6'(pick(64 / nbytes) * nbytes);
      else addr[5:0] = 6'(pick(64));
      if (burst == AXI_BURST_WRAP) begin
        len = (2 << pick(4)) - 1;
      end else if (burst == AXI_BURST_FIXED) begin
        len = pick(8);
      end else begin
        longint unsigned room;
        len  = chance(70) ? pick(4) : (chance(80) ? pick(16) : pick(64));
        room = (4096 - (addr[11:0] & ~(nbytes - 1))) / nbytes;
        if (len > room - 1) len = room - 1;
      end
    end
    txn = build(
        write,
        addr,
        len,
        size,
        burst,
        AXI_ID_W'(pick(
            id_count
        )),
        random_tenant ? AXI_USER_W'(pick(
            NUM_TENANTS)) : AXI_USER_W'(tenant)
    );
    txn.lock = chance(5);
    if (write) begin
      foreach (txn.beats[i]) begin
        line_mask_t strb = txn.beats[i].lanes;
        if (!full_writes && chance(30)) strb &= random_mask();
        if (stray_strobes && chance(20)) strb |= random_mask() & ~txn.beats[i].lanes;
        txn.wdata.push_back(random_line());
        txn.wstrb.push_back(strb);
      end
    end
    return txn;
  endfunction

  function void tick(cycle_t now, bit rst_n);
    if (!rst_n) begin
      reset();
      drive_idle();
      return;
    end

    // Handshakes seen at this edge
    if (vif.arready || vif.awready || vif.wready) begin
      if (!ctx.traffic_allowed(now)) begin
        tb_log::error($sformatf("port %0d: READY high before both host ports were ready", port));
      end
    end
    if (vif.arvalid && vif.arready) read_accepted(now);
    if (vif.awvalid && vif.awready) write_accepted(now);
    if (vif.wvalid && vif.wready) begin
      w_queue[0].w_sent++;
      write_beats++;
      if (w_queue[0].w_sent == w_queue[0].beats.size()) void'(w_queue.pop_front());
      w_shown = 0;
    end
    if (vif.rvalid && vif.rready) read_beat(now);
    if (vif.bvalid && vif.bready) write_response(now);

    // New random bursts
    if (enabled) begin
      if (ar_queue.size() < 2 && reads_open + ar_queue.size() < max_reads && chance(
              read_percent
          )) begin
        ar_queue.push_back(random_txn(0));
      end
      if (aw_queue.size() < 2 && writes_open + aw_queue.size() < max_writes && chance(
              write_percent
          )) begin
        aw_queue.push_back(random_txn(1));
      end
    end

    // Address channels hold their request until taken
    if (withdraw_stalled_ar && ar_shown && vif.arvalid && !vif.arready) begin
      $display("selfcheck: port %0d withdraws a stalled AR", port);
      withdraw_stalled_ar = 0;
      ar_shown = 0;
      vif.arvalid <= 1'b0;
      return;
    end
    if (!ar_shown && ar_queue.size() > 0 && chance(valid_percent)) ar_shown = 1;
    if (ar_shown) begin
      tb_axi_txn txn = ar_queue[0];
      vif.arvalid <= 1'b1;
      vif.arid <= MEM_ID_W'(txn.id);
      vif.araddr <= txn.addr;
      vif.arlen <= AXI_LEN_W'(txn.len);
      vif.arsize <= 3'(txn.size);
      vif.arburst <= txn.burst;
      vif.arlock <= txn.lock;
      vif.aruser <= txn.user;
    end else begin
      vif.arvalid <= 1'b0;
    end
    if (!aw_shown && aw_queue.size() > 0 && chance(valid_percent)) aw_shown = 1;
    if (aw_shown) begin
      tb_axi_txn txn = aw_queue[0];
      vif.awvalid <= 1'b1;
      vif.awid <= MEM_ID_W'(txn.id);
      vif.awaddr <= txn.addr;
      vif.awlen <= AXI_LEN_W'(txn.len);
      vif.awsize <= 3'(txn.size);
      vif.awburst <= txn.burst;
      vif.awlock <= txn.lock;
      vif.awuser <= txn.user;
    end else begin
      vif.awvalid <= 1'b0;
    end
    if (!w_shown && w_queue.size() > 0 && chance(valid_percent)) w_shown = 1;
    if (w_shown) begin
      tb_axi_txn txn = w_queue[0];
      vif.wvalid <= 1'b1;
      vif.wdata  <= txn.wdata[txn.w_sent];
      vif.wstrb  <= txn.wstrb[txn.w_sent];
      vif.wlast  <= txn.w_sent + 1 == txn.beats.size();
    end else begin
      vif.wvalid <= 1'b0;
    end
    vif.rready <= chance(rready_percent);
    vif.bready <= chance(bready_percent);
  endfunction

  function void read_accepted(cycle_t now);
    tb_axi_txn txn = ar_queue.pop_front();
    ar_shown   = 0;
    txn.issue  = now;
    txn.issued = 1;
    if (first_ar_accept == NEVER) first_ar_accept = now;
    if (!txn.decerr)
      foreach (txn.beats[i]) txn.reads.push_back(ctx.model.read_begin(txn.beats[i].line, now));
    reads_out[int'(txn.id)].push_back(txn);
    reads_open++;
    tb_log::count(
        txn.burst == AXI_BURST_FIXED ? "dev_read_fixed" :
                  (txn.burst == AXI_BURST_WRAP ? "dev_read_wrap" : "dev_read_incr"));
  endfunction

  function void write_accepted(cycle_t now);
    tb_axi_txn txn = aw_queue.pop_front();
    aw_shown   = 0;
    txn.issue  = now;
    txn.issued = 1;
    if (!txn.decerr) begin
      foreach (txn.beats[i]) begin
        line_mask_t mask = txn.wstrb[i] & txn.beats[i].lanes;
        if (mask != '0) begin
          txn.recs.push_back(ctx.model.write_begin(
                             txn.beats[i].line,
                             mask,
                             txn.wdata[i],
                             now,
                             longint'(port * 64 + int'(txn.id)),
                             txn.uid,
                             txn.uid,
                             i
                             ));
        end
      end
    end
    w_queue.push_back(txn);
    writes_out[int'(txn.id)].push_back(txn);
    writes_open++;
    tb_log::count(
        txn.burst == AXI_BURST_FIXED ? "dev_write_fixed" :
                  (txn.burst == AXI_BURST_WRAP ? "dev_write_wrap" : "dev_write_incr"));
  endfunction

  function void read_beat(cycle_t now);
    int id = int'(vif.rid);
    tb_axi_txn txn;
    tb_beat_t beat;
    string text;
    bit last;
    if (!reads_out.exists(id) || reads_out[id].size() == 0) begin
      tb_log::error($sformatf("port %0d: R beat for ID %0d with no read outstanding", port, id));
      return;
    end
    txn  = reads_out[id][0];
    beat = txn.beats[txn.beats_seen];
    last = txn.beats_seen == txn.len;
    txn.describe(text);
    read_beats++;
    tb_log::check(vif.rlast == last, $sformatf(
                  "%s: RLAST %0d on beat %0d", text, vif.rlast, txn.beats_seen));
    txn.resp.push_back(vif.rresp);
    txn.rdata.push_back(vif.rdata);
    if (txn.decerr) begin
      tb_log::check(
          vif.rresp == AXI_RESP_DECERR && vif.rdata == '0, $sformatf(
          "%s: beat %0d resp %0d, want DECERR with zero data", text, txn.beats_seen, vif.rresp));
    end else if (vif.rresp == AXI_RESP_OKAY) begin
      void'(ctx.model.read_end(
          txn.reads[txn.beats_seen],
          now,
          vif.rdata,
          1,
          $sformatf(
              "%s beat %0d", text, txn.beats_seen)
      ));
      check_not_host_exclusive(beat.line, txn.issue, text);
    end else begin
      void'(ctx.model.read_end(txn.reads[txn.beats_seen], now, vif.rdata, 0, ""));
      tb_log::check(vif.rresp == AXI_RESP_SLVERR && ctx.fill_may_fail(beat.line), $sformatf(
                    "%s: beat %0d line %h resp %0d", text, txn.beats_seen, beat.line, vif.rresp));
      if (vif.rresp == AXI_RESP_SLVERR) tb_log::count("dev_read_slverr");
    end
    txn.beats_seen++;
    if (last) begin
      void'(reads_out[id].pop_front());
      reads_open--;
      txn.finish = now;
      txn.done   = 1;
      bursts_done++;
    end
  endfunction

  function void write_response(cycle_t now);
    int id = int'(vif.bid);
    tb_axi_txn txn;
    string text;
    bit may_fail = 0;
    if (!writes_out.exists(id) || writes_out[id].size() == 0) begin
      tb_log::error($sformatf("port %0d: B for ID %0d with no write outstanding", port, id));
      return;
    end
    txn = writes_out[id].pop_front();
    writes_open--;
    txn.describe(text);
    txn.resp.push_back(vif.bresp);
    tb_log::check(txn.w_sent == txn.beats.size(), $sformatf("%s: B before its last W beat", text));
    foreach (txn.beats[i]) if (ctx.fill_may_fail(txn.beats[i].line)) may_fail = 1;
    if (txn.decerr) begin
      tb_log::check(vif.bresp == AXI_RESP_DECERR, $sformatf(
                    "%s: BRESP %0d, want DECERR", text, vif.bresp));
    end else if (vif.bresp == AXI_RESP_SLVERR && may_fail) begin
      // A beat that could not be filled is not applied, so its lines are no longer known
      foreach (txn.beats[i]) ctx.model.mark_unchecked(txn.beats[i].line);
      tb_log::count("dev_write_slverr");
    end else begin
      tb_log::check(vif.bresp == AXI_RESP_OKAY, $sformatf("%s: BRESP %0d", text, vif.bresp));
      foreach (txn.beats[i]) check_not_host_exclusive(txn.beats[i].line, txn.issue, text);
    end
    foreach (txn.recs[i]) ctx.model.write_end(txn.recs[i], now);
    txn.finish = now;
    txn.done   = 1;
    bursts_done++;
  endfunction

  // No device access may complete while the host held the line exclusive throughout
  function void check_not_host_exclusive(line_t line, cycle_t issue, string text);
    cycle_t since;
    if (ctx.host == null) return;
    since = ctx.host.exclusive_since(line);
    tb_log::check(
        since == NEVER || since >= issue, $sformatf(
        "%s: line %h completed while the host held it exclusive since %0d", text, line, since));
  endfunction
endclass
