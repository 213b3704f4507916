// HBM and DDR5 memory models: sparse line stores behind AXI4 slaves

class tb_sparse_mem;
  string name;
  line_data_t data[longint unsigned];
  bit read_error[longint unsigned];
  bit write_error[longint unsigned];
  int unsigned busy[longint unsigned];
  int unsigned reads_of[longint unsigned];
  int unsigned writes_of[longint unsigned];

  function new(string name);
    this.name = name;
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

class tb_mem_access;
  logic [MEM_ID_W-1:0] id;
  longint unsigned line;
  line_data_t data;
  line_mask_t strb;
  cycle_t due;
  bit has_data;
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
    foreach (write_wait[i]) release_line(write_wait[i].line);
    foreach (read_list[i]) release_line(read_list[i].line);
    foreach (write_list[i]) release_line(write_list[i].line);
    if (read_head != null) release_line(read_head.line);
    if (write_head != null) release_line(write_head.line);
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

  function void release_line(longint unsigned line);
    if (mem.busy.exists(line) && mem.busy[line] > 0) mem.busy[line]--;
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
    if (mem.busy.exists(line) && mem.busy[line] > 0) begin
      tb_log::error(
          $sformatf(
          "%s %s: second access to memory line %h while one is in flight", name, kind, line));
      ok = 0;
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
      if (read_ids.exists(access.id)) begin
        tb_log::error($sformatf("%s: read ID %0d reused while outstanding", name, access.id));
      end
      read_ids[access.id] = 1;
      mem.busy[access.line] = mem.busy.exists(access.line) ? mem.busy[access.line] + 1 : 1;
      mem.reads_of[access.line] = mem.reads_of.exists(access.line) ? mem.reads_of[access.line] + 1 :
          1;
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
      release_line(read_head.line);
      read_ids.delete(read_head.id);
      read_head = null;
    end
    if (vif.bvalid && vif.bready && write_head != null) begin
      release_line(write_head.line);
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
      if (mem.read_error.exists(read_head.line)) begin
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
    vif.arready <= fixed_latency || chance(ready_percent);
    vif.awready <= fixed_latency || chance(ready_percent);
    vif.wready  <= fixed_latency || chance(ready_percent);
  endfunction

  function void write_data(tb_mem_access access, line_data_t data, line_mask_t strb, cycle_t now);
    access.has_data = 1;
    if (mem.write_error.exists(access.line)) begin
      access.resp = AXI_RESP_SLVERR;
    end else begin
      mem.merge(access.line, data, strb);
      access.resp = AXI_RESP_OKAY;
    end
    mem.writes_of[access.line] = mem.writes_of.exists(access.line) ?
        mem.writes_of[access.line] + 1 : 1;
    access.due = due_time(now);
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
