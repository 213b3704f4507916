// Environment: the crossbar, device ports, host agent and lane around one bank, with the checks

// One bias flip for the migration engine model
class flip_job;
  logic [PAGE_W-1:0] page;
  tenant_t tenant;
  bit to_dev;
  bit from_bank;
  // A failed table read ends the flip without a drain. A failed table write
  // drains the page again the other way before the fence drops.
  bit fail_read;
  bit fail_write;
  bit redrain;
  bit failed;
endclass

class tb_env;
  virtual tb_bank_bus_if bus;
  int unsigned bank_id;
  ref_model model;
  lane_model lane;
  host_model host;

  string test_name;
  longint unsigned cycle;
  longint unsigned cycle_limit;
  bit init_seen;
  akm_cfg_t cfg;

  // Request channel. With port_arbiter set, device requests wait in one queue per port and
  // are offered round-robin, skipping a port whose head tenant the bank holds, as the
  // crossbar does. With ignore_probe_only set, requests are offered even while the bank has
  // room only for probes, to reach its own admission limit.
  bank_op issue_q[$];
  bit port_arbiter;
  bit ignore_probe_only;
  bank_op port_q[NUM_DEV_PORTS][$];
  int unsigned port_pointer;
  bank_op presented;
  bank_op rd_slot[NUM_DEV_PORTS][DEV_TAGS];
  bank_op wr_slot[NUM_DEV_PORTS][DEV_TAGS];
  int unsigned dev_out;
  int unsigned probes_accepted;
  int unsigned probe_done_seen;
  int unsigned requests[NUM_TENANTS];
  int unsigned hits[NUM_TENANTS];
  int unsigned misses[NUM_TENANTS];
  int unsigned host_unexpected_faults;
  int unsigned expected_host_unexpected;
  line_t unexpected_lines[$];
  int unsigned bank_faults;
  int written_version[line_t];

  bit snoop_offered;

  // Write-back buffer queries: directed ones wait in query_q, and every cycle's query waits
  // in query_sent for its answer two edges later
  buffer_query query_q[$];
  buffer_query query_sent[$];
  int unsigned query_pct;
  int unsigned directed_left;
  int unsigned queries_checked;
  int unsigned queries_busy;

  // Failed write-backs waiting for their WB_ERR report, by buffer entry (the low bits of
  // the lane tag), with the step whose B carried the error. Scrubs that wait together start
  // round-robin by entry, after the entry scrubbed last, and a scrub that needs no snoop and
  // meets nothing on its line reports as it passes the pipeline. A test whose scrubs have to
  // wait clears wb_err_in_order, and then only the failed entry is matched.
  line_t wb_tag_line[int unsigned];
  longint unsigned wb_err_step[int unsigned];
  line_t wb_err_line[int unsigned];
  int unsigned wb_err_pointer;
  int unsigned wb_err_checked;
  bit wb_err_in_order;

  // Data lost by a failed write-back, by line, and the step at which its WB_ERR was seen.
  // A read that reaches the bank after that step gets what memory holds, never this data.
  data_t lost_reported[line_t];
  longint unsigned lost_report_step[line_t];

  // Stray GoAcks, one per cycle, which keep the pipeline raising faults
  int unsigned stray_goacks;
  line_t stray_goack_line;

  // Reset
  int unsigned reset_left;
  bit present_in_reset;
  longint unsigned release_cycle;
  longint unsigned init_cycle;

  // Random traffic
  bit dev_active;
  int unsigned dev_pct;
  line_t dev_lines[$];
  line_t ro_lines[$];
  int unsigned write_pct;
  int unsigned full_pct;
  int unsigned ro_pct;
  tenant_t dev_tenant_lo;
  tenant_t dev_tenant_hi;
  int unsigned dev_ops_target;
  int unsigned dev_ops_issued;
  bit host_active;
  int unsigned probe_pct;
  int unsigned grant_ready_pct;
  int unsigned snoop_ready_pct;

  // Migration engine model for bias flips. It takes the bank's flip requests while
  // flip_auto is set, raises the fence, waits fence_delay cycles, sends one flip probe
  // per line of the page in this bank, waits for them, writes the bias into the lane
  // model, waits table_delay cycles and drops the fence with a wake. Flips of the pages
  // in read_fails and write_fails fail at their table read or write. With refuse_other
  // set, a bank request is refused while its tenant has a flip of another page waiting
  // to start, as the engine keeps one pending flip per tenant.
  typedef enum int {
    FLIP_IDLE,
    FLIP_FENCE,
    FLIP_DRAIN,
    FLIP_TABLE
  } flip_state_e;
  bit flip_auto;
  bit flip_hold;
  bit refuse_other;
  bit read_fails[logic [PAGE_W-1:0]];
  bit write_fails[logic [PAGE_W-1:0]];
  int unsigned flip_refusals;
  int unsigned flips_failed;
  flip_job flip_jobs[$];
  flip_job flip_now;
  flip_state_e flip_state;
  int unsigned flip_wait;
  int unsigned fence_delay;
  int unsigned table_delay;
  bank_op flip_probes[$];
  int unsigned flip_done_base;
  int unsigned flips_done;
  int unsigned flip_requests;
  int unsigned host_bias_faults;
  line_t host_bias_lines[$];
  longint unsigned fence_up_cycle;
  longint unsigned wake_cycle;

  function new(virtual tb_bank_bus_if bus, int unsigned bank_id);
    this.bus = bus;
    this.bank_id = bank_id;
    model = new();
    lane = new(bank_id);
    host = new(model, bank_id);
    cycle_limit = 400000;
    fence_delay = 4;
    table_delay = 20;
    dev_pct = 70;
    write_pct = 50;
    full_pct = 30;
    ro_pct = 5;
    dev_tenant_lo = 0;
    dev_tenant_hi = 3;
    grant_ready_pct = 100;
    snoop_ready_pct = 100;
    wb_err_in_order = 1'b1;
    cfg = '0;
    cfg.remap_base = RESET_REMAP_BASE;
    cfg.frame_table_base = RESET_FRAME_TABLE_BASE;
    cfg.bitmap_base = RESET_BITMAP_BASE;
    cfg.frame_first = RESET_FRAME_FIRST;
    cfg.frame_count = RESET_FRAME_COUNT;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      cfg.way_mask[t] = '1;
      cfg.mshr_min[t] = '0;
      cfg.mshr_max[t] = MSHR_COUNT_W'(MSHRS);
    end
    cfg.flush_lo = '0;
    cfg.flush_hi = '1;
  endfunction

  function line_t bank_line(int unsigned set, int unsigned tag);
    return line_of(bank_id[BANK_W-1:0], set[BANK_SET_W-1:0], tag[BANK_TAG_W-1:0]);
  endfunction

  function line_t way_probe_line(int unsigned set, int unsigned way);
    line_t line;
    line = '0;
    line[BANK_SET_W-1:0] = set[BANK_SET_W-1:0];
    line[BANK_SET_W+:BANK_WAY_W] = way[BANK_WAY_W-1:0];
    return line;
  endfunction

  // Cycle-by-cycle work at the falling edge. The reset is driven from here too, so that it
  // starts and ends between two rising edges like every other input.
  function void step();
    cycle++;
    tb_log::cycle = cycle;
    host.cycle = cycle;
    if (cycle > cycle_limit) begin
      tb_log::error($sformatf(
                    "watchdog: test %s still running after %0d cycles", test_name, cycle_limit));
      dump_state();
      $display("TEST FAILED");
      $finish;
    end

    if (bus.rst_n === 1'b1) begin
      if (bus.m_init_done === 1'b1 && !init_seen) begin
        init_seen = 1'b1;
        init_cycle = cycle;
        cfg.traffic_enable = 1'b1;
        tb_log::info($sformatf("bank init_done, %0d cycles after reset", cycle - release_cycle));
      end
      observe_request();
      observe_device();
      if (bus.m_grant_fire) host.on_grant(bus.m_grant);
      if (bus.m_snoop_fire) observe_snoop(bus.m_snoop);
      if (bus.m_lane_fire) observe_lane(bus.m_lane_req);
      observe_stat();
      observe_fault();
      observe_flip_request();
      check_limits();
      if (query_sent.size() >= 2) check_query(query_sent.pop_front());
    end
    if (bus.m_after_reset_edge === 1'b1) check_quiet();

    if (reset_left != 0) begin
      if (bus.rst_n === 1'b1) on_reset();
      query_sent.delete();
      bus.rst_n = 1'b0;
      reset_left--;
      drive_reset();
      return;
    end
    if (bus.rst_n !== 1'b1) begin
      bus.rst_n = 1'b1;
      release_cycle = cycle;
    end

    snoop_offered = bus.snoop_valid_now === 1'b1;
    if (init_seen) make_traffic();
    while (host.outbox.size() != 0) issue_q.push_back(host.outbox.pop_front());
    drive();
  endfunction

  // One edge into reset the bank's registers are cleared, so its outputs must be quiet
  function void check_quiet();
    string active;
    active = "";
    if (bus.m_req_fire) active = {active, " req accepted"};
    if (bus.m_rd_valid != 0) active = {active, $sformatf(" dev_rsp.rd_valid %04b", bus.m_rd_valid)};
    if (bus.m_wr_valid != 0) active = {active, $sformatf(" dev_rsp.wr_valid %04b", bus.m_wr_valid)};
    if (bus.m_grant_valid) active = {active, " host.grant_valid"};
    if (bus.m_snoop_valid) active = {active, " host.snoop_valid"};
    if (bus.m_lane_valid) active = {active, " lane.req_valid"};
    if (bus.m_hit) active = {active, " stat.hit"};
    if (bus.m_miss) active = {active, " stat.miss"};
    if (bus.m_probe_done) active = {active, " stat.probe_done"};
    if (bus.m_init_done) active = {active, " stat.init_done"};
    if (bus.m_fault_valid) active = {active, " fault.valid"};
    if (bus.m_wbb_busy) active = {active, " wbb.busy"};
    if (active != "") begin
      tb_log::error($sformatf("bank outputs active after a reset edge:%s", active));
    end
  endfunction

  // A request offered from one edge into reset on must not be taken before init_done
  function void drive_reset();
    drive_idle();
    if (!present_in_reset || bus.m_reset_edge !== 1'b1) return;
    if (presented == null && issue_q.size() != 0) presented = issue_q.pop_front();
    bus.req_valid = presented != null;
    bus.req = presented != null ? presented.pack() : '0;
  endfunction

  // What the testbench drops when the reset starts: every request in flight and the host's
  // lines. Memory keeps what it holds, so a line whose newest data was still in the bank or
  // the host reverts to the version that reached memory.
  function void on_reset();
    data_t mem;
    int version;
    int unsigned reverted;
    int unsigned lane_dropped;
    reverted = 0;
    foreach (model.versions[line]) begin
      mem = lane.read_mem(line);
      version = model.find_version(line, mem, 0);
      if (version < 0) begin
        tb_log::error($sformatf(
                      "at reset, memory holds data for line %08h that is no version of it%s",
                      line,
                      model.whose(
                          mem
                      )
                      ));
      end else if (version != model.newest(line)) begin
        reverted++;
        tb_log::trace(line, $sformatf(
                      "reset: memory holds version %0d of %0d", version, model.newest(line)));
      end
      model.set_value(line, mem);
    end
    model.drop_in_flight();
    lane_dropped = lane.drop_in_flight();
    tb_log::info($sformatf(
                 "reset: %0d device requests, %0d host requests, %0d snoops, %0d lane accesses dropped; %0d lines revert to older data",
                 dev_out,
                 host.outstanding,
                 host.snoops_waiting(),
                 lane_dropped,
                 reverted
                 ));
    tb_log::count("resets");
    tb_log::count("lines reverted by reset", reverted);
    tb_log::count("lane accesses dropped by reset", lane_dropped);
    if (host.goacks.size() != 0) tb_log::count("resets with a GoAck outstanding");
    if (host.snoops_waiting() != 0) tb_log::count("resets with a snoop outstanding");
    host.reset();
    issue_q.delete();
    foreach (port_q[p]) port_q[p].delete();
    presented = null;
    for (int p = 0; p < NUM_DEV_PORTS; p++) begin
      for (int t = 0; t < DEV_TAGS; t++) begin
        rd_slot[p][t] = null;
        wr_slot[p][t] = null;
      end
    end
    dev_out = 0;
    probes_accepted = 0;
    probe_done_seen = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      requests[t] = 0;
      hits[t] = 0;
      misses[t] = 0;
    end
    written_version.delete();
    wb_tag_line.delete();
    wb_err_step.delete();
    wb_err_line.delete();
    wb_err_pointer = 0;
    stray_goacks   = 0;
    // A request can be lost with the register in reset after its HOST_BIAS went out
    if (flip_requests != 0 && host_bias_faults == 0) begin
      tb_log::error(
          $sformatf(
          "at reset: %0d HOST_BIAS faults but %0d flip requests", host_bias_faults, flip_requests));
    end
    host_bias_faults = 0;
    flip_requests = 0;
    flip_refusals = 0;
    flip_jobs.delete();
    flip_now   = null;
    flip_state = FLIP_IDLE;
    flip_probes.delete();
    directed_left -= query_q.size();
    foreach (query_sent[i]) if (query_sent[i].directed) directed_left--;
    query_q.delete();
    init_seen = 1'b0;
    cfg.traffic_enable = 1'b0;
  endfunction

  function void drive_idle();
    bus.cfg = cfg;
    bus.req_valid = 1'b0;
    bus.req = '0;
    bus.grant_ready = 1'b0;
    bus.snoop_ready = 1'b0;
    bus.snoop_done_valid = 1'b0;
    bus.snoop_done = '0;
    bus.goack_valid = 1'b0;
    bus.goack_line = '0;
    bus.lane_req_ready = 1'b0;
    bus.lane_rsp_valid = 1'b0;
    bus.lane_rsp = '0;
    bus.wbb_query_valid = 1'b0;
    bus.wbb_query_line = '0;
    bus.fence_valid = 1'b0;
    bus.fence_page = '0;
    bus.flip_wake = 1'b0;
    bus.flip_wake_failed = 1'b0;
    bus.flip_wake_to_device = 1'b0;
    bus.flip_req_ready = 1'b0;
    bus.flip_req_refused = 1'b0;
  endfunction

  function void observe_request();
    bank_op op;
    if (!bus.m_req_fire) return;
    if (presented == null) begin
      tb_log::error("request accepted while none was presented");
      return;
    end
    op = presented;
    presented = null;
    if (!init_seen)
      tb_log::error($sformatf("request accepted before init_done: %s", op.describe()));
    if (bus.m_req != op.pack())
      tb_log::error("testbench: accepted request differs from the one presented");
    model.accept(op, cycle);
    tb_log::trace(op.line, $sformatf("bank accepts %s", op.describe()));
    if (op.is_probe()) probes_accepted++;
    else requests[op.tenant]++;
    if (op.is_host()) host.on_accept(op);
    tb_log::count({"request ", op.op.name()});
  endfunction

  function void observe_device();
    bank_op op;
    for (int p = 0; p < NUM_DEV_PORTS; p++) begin
      if (bus.m_rd_valid[p]) begin
        op = bus.m_rd[p].tag < DEV_TAGS ? rd_slot[p][bus.m_rd[p].tag] : null;
        if (op == null || !op.accepted) begin
          tb_log::error(
              $sformatf(
              "read answer on port %0d tag %0d with no read outstanding", p, bus.m_rd[p].tag));
        end else begin
          rd_slot[p][bus.m_rd[p].tag] = null;
          dev_out--;
          check_read(op, bus.m_rd[p].err, bus.m_rd[p].data);
        end
      end
      if (bus.m_wr_valid[p]) begin
        op = bus.m_wr[p].tag < DEV_TAGS ? wr_slot[p][bus.m_wr[p].tag] : null;
        if (op == null || !op.accepted) begin
          tb_log::error(
              $sformatf(
              "write ack on port %0d tag %0d with no write outstanding", p, bus.m_wr[p].tag));
        end else begin
          wr_slot[p][bus.m_wr[p].tag] = null;
          dev_out--;
          check_write(op, bus.m_wr[p].err);
        end
      end
    end
  endfunction

  // A read whose version went into a failed write-back may return what memory holds. If it
  // was unanswered at the failure or came before the WB_ERR it may instead wait for the
  // scrub, and if it came after the WB_ERR memory's data is all that is left. A read that
  // expects a newer write than the lost one gets no such choice.
  function bit lost_write_window(bank_op op);
    return lane.lost_data.exists(op.line) && op.expected == lane.lost_data[op.line];
  endfunction

  function bit lost_after_report(bank_op op, data_t data);
    return lost_reported.exists(op.line) && op.accept_cycle > lost_report_step[op.line] &&
        data == lost_reported[op.line] && data != lane.read_mem(op.line);
  endfunction

  function void check_read(bank_op op, bit err, data_t data);
    bit failed_fill;
    int version;
    op.answered = 1'b1;
    op.answer_cycle = cycle;
    op.got_err = err;
    op.got_data = data;
    tb_log::trace(op.line, $sformatf(
                  "read answer err %0b data %0128h for seq %0d", err, data, op.seq));
    if (!op.resolved) begin
      tb_log::error($sformatf(
                    "read answered while the host held the line exclusive and had not given it up: %s",
                    op.describe()
                    ));
      return;
    end
    failed_fill = lane.last_err_fill.exists(op.line) &&
        lane.last_err_fill[op.line] + 4 >= op.accept_cycle;
    if (err) begin
      tb_log::count("device read SLVERR");
      if (!op.expect_err && !failed_fill) begin
        tb_log::error($sformatf("read got SLVERR with no failed fill: %s", op.describe()));
      end
    end else if (op.expect_err) begin
      tb_log::error($sformatf("read expected SLVERR, got OKAY: %s", op.describe()));
    end else if (lost_after_report(op, data)) begin
      tb_log::error($sformatf(
                    "read that reached the bank after the line's WB_ERR (step %0d) returned the lost data: %s",
                    lost_report_step[op.line],
                    op.describe()
                    ));
    end else if (data != op.expected && lost_write_window(op) && data == lane.read_mem(op.line)) begin
      tb_log::count("device read served from memory after a lost write-back");
    end else if (data != op.expected) begin
      version = model.find_version(op.line, data, 0);
      if (version >= 0) begin
        tb_log::error($sformatf(
                      "read returned version %0d where version %0d was newest at its acceptance (newest acked %0d), for %s:%s",
                      version,
                      op.version,
                      op.lowest,
                      op.describe(),
                      data_diff(
                          data, op.expected
                      )
                      ));
      end else begin
        tb_log::error($sformatf(
                      "read data matches no version of the line for %s%s:%s",
                      op.describe(),
                      model.whose(
                          data
                      ),
                      data_diff(
                          data, op.expected
                      )
                      ));
      end
    end
  endfunction

  function void check_write(bank_op op, bit err);
    op.answered = 1'b1;
    op.answer_cycle = cycle;
    op.got_err = err;
    tb_log::trace(op.line, $sformatf("write ack err %0b for seq %0d", err, op.seq));
    if (!op.resolved) begin
      tb_log::error($sformatf(
                    "write acked while the host held the line exclusive and had not given it up: %s",
                    op.describe()
                    ));
      return;
    end
    if (host.flag(host.copy_live, op.line) && host.copy_version[op.line] < op.version) begin
      tb_log::error($sformatf(
                    "write acked while the host still holds a %s copy without it (never back-invalidated): %s",
                    host.state_of(
                        op.line
                    ).name(),
                    op.describe()
                    ));
    end
    if (err != op.expect_err) begin
      tb_log::error($sformatf(
                    "write answered %s, expected %s: %s",
                    err ? "SLVERR" : "OKAY",
                    op.expect_err ? "SLVERR" : "OKAY",
                    op.describe()
                    ));
    end
    if (err) tb_log::count("device write SLVERR");
    else if (!op.expect_err) model.completed(op.line, op.version);
  endfunction

  // A write-back carries a whole version of its line, never older than one already sent
  function void observe_lane(akm_lane_req_t req);
    int version;
    if (!model.known(req.line)) begin
      tb_log::error(
          $sformatf(
          "lane %s of line %08h, which was never requested", req.write ? "write" : "read", req.line
          ));
    end else if (req.write) begin
      version = model.find_version(req.line, req.data, 0);
      if (version < 0) begin
        tb_log::error($sformatf(
                      "write-back of line %08h carries data that is no version of it%s",
                      req.line,
                      model.whose(
                          req.data
                      )
                      ));
      end else if (written_version.exists(req.line) && version < written_version[req.line]) begin
        tb_log::error($sformatf(
                      "write-back of line %08h carries version %0d after version %0d was written",
                      req.line,
                      version,
                      written_version[req.line]
                      ));
      end else begin
        written_version[req.line] = version;
      end
    end
    if (req.write) wb_tag_line[int'(req.tag[WBB_W-1:0])] = req.line;
    lane.accept(req, cycle);
  endfunction

  // Device-biased pages never see a snoop
  function void observe_snoop(akm_d2h_snp_t snoop);
    if (lane.device_biased(snoop.line)) begin
      tb_log::error($sformatf(
                    "%s for line %08h of a device-biased page", snoop.opcode.name(), snoop.line));
    end
    host.on_snoop(snoop);
  endfunction

  function void observe_stat();
    if (bus.m_hit || bus.m_miss) begin
      if (bus.m_hit) hits[bus.m_stat_tenant]++;
      if (bus.m_miss) misses[bus.m_stat_tenant]++;
      if (hits[bus.m_stat_tenant] + misses[bus.m_stat_tenant] > requests[bus.m_stat_tenant]) begin
        tb_log::error($sformatf(
                      "tenant %0d has more hit and miss pulses than requests", bus.m_stat_tenant));
      end
    end
    if (bus.m_probe_done) begin
      probe_done_seen++;
      if (probe_done_seen > probes_accepted) tb_log::error("probe_done with no probe outstanding");
    end
  endfunction

  function void observe_fault();
    akm_fault_t fault;
    bit found;
    if (!bus.m_fault_valid) return;
    fault = bus.m_fault;
    bank_faults++;
    tb_log::count({"fault ", fault.kind.name()});
    if (fault.source != FSRC_BANK0 + FAULT_SRC_W'(bank_id)) begin
      tb_log::error($sformatf(
                    "fault %s with source %0d, expected %0d",
                    fault.kind.name(),
                    fault.source,
                    FSRC_BANK0 + bank_id
                    ));
    end
    case (fault.kind)
      FLT_FILL_ERR, FLT_WB_ERR: begin
        found = 1'b0;
        foreach (lane.failures[i]) begin
          if (lane.failures[i].line == fault.line &&
              lane.failures[i].write == (fault.kind == FLT_WB_ERR)) begin
            if (fault.kind == FLT_FILL_ERR && lane.failures[i].tenant != fault.tenant) begin
              tb_log::error($sformatf(
                            "FILL_ERR fault for line %08h names tenant %0d, the fill was tenant %0d",
                            fault.line,
                            fault.tenant,
                            lane.failures[i].tenant
                            ));
            end
            lane.failures.delete(i);
            found = 1'b1;
            break;
          end
        end
        if (!found) begin
          tb_log::error($sformatf(
                        "fault %s for line %08h with no failed lane access to match",
                        fault.kind.name(),
                        fault.line
                        ));
        end
        if (fault.kind == FLT_WB_ERR) begin
          check_wb_error_order(fault.line);
          if (lane.lost_data.exists(fault.line)) begin
            lost_reported[fault.line] = lane.lost_data[fault.line];
            lost_report_step[fault.line] = cycle;
          end
        end
      end
      FLT_HOST_UNEXPECTED: begin
        host_unexpected_faults++;
        unexpected_lines.push_back(fault.line);
      end
      FLT_HOST_BIAS: begin
        host_bias_faults++;
        host_bias_lines.push_back(fault.line);
        if (!lane.device_biased(fault.line)) begin
          tb_log::error($sformatf("HOST_BIAS for line %08h of a host-biased page", fault.line));
        end
        // Once per host request, not again when it asks after a wake
        if (!host.inflight.exists(
                fault.line
            ) || host.inflight[fault.line].op inside {OP_H_DIRTYEVICT, OP_H_CLEANEVICT}) begin
          tb_log::error($sformatf(
                        "HOST_BIAS for line %08h with no host request in flight", fault.line));
        end else if (host.inflight[fault.line].bias_logged) begin
          tb_log::error($sformatf("second HOST_BIAS for the host request on line %08h", fault.line
                        ));
        end else begin
          host.inflight[fault.line].bias_logged = 1'b1;
        end
      end
      default:
      tb_log::error($sformatf("bank raised fault %s (line %08h)", fault.kind.name(), fault.line));
    endcase
  endfunction

  function void note_wb_error(int unsigned entry);
    if (!wb_tag_line.exists(entry)) begin
      tb_log::error($sformatf("write-back B on lane tag entry %0d with no write sent", entry));
      return;
    end
    if (wb_err_step.exists(entry)) begin
      tb_log::error($sformatf("second failed write-back on entry %0d before its report", entry));
    end
    wb_err_step[entry] = cycle;
    wb_err_line[entry] = wb_tag_line[entry];
  endfunction

  // The report seen now was picked for its scrub five cycles ago, among the entries whose
  // error B had been taken by then (driven at least six steps ago) and were not yet reported
  function void check_wb_error_order(line_t line);
    int expected;
    int reported;
    int unsigned entry;
    expected = -1;
    reported = -1;
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      entry = (wb_err_pointer + i) % WBB_ENTRIES;
      if (wb_err_step.exists(entry) && wb_err_step[entry] + 6 <= cycle) begin
        if (expected < 0) expected = entry;
        if (wb_err_line[entry] == line && reported < 0) reported = entry;
      end
    end
    if (!wb_err_in_order) expected = reported;
    if (reported < 0) begin
      tb_log::error($sformatf("WB_ERR for line %08h, which has no failed write-back waiting", line
                    ));
      return;
    end
    if (reported != expected) begin
      tb_log::error($sformatf(
                    "WB_ERR for entry %0d (line %08h) while entry %0d (line %08h) came first after entry %0d",
                    reported,
                    line,
                    expected,
                    wb_err_line[expected],
                    (wb_err_pointer + WBB_ENTRIES - 1) % WBB_ENTRIES
                    ));
    end
    wb_err_checked++;
    wb_err_step.delete(reported);
    wb_err_line.delete(reported);
    wb_err_pointer = (reported + 1) % WBB_ENTRIES;
  endfunction

  // MSHR limits seen through the fills in flight at the lane (each needs its own MSHR)
  function void check_limits();
    int unsigned reserved;
    int unsigned above_min;
    int unsigned total;
    reserved = 0;
    above_min = 0;
    total = 0;
    for (int t = 0; t < NUM_TENANTS; t++) reserved += cfg.mshr_min[t];
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (lane.fills_out[t] > cfg.mshr_max[t]) begin
        tb_log::error($sformatf(
                      "tenant %0d has %0d fills in flight, over its MSHR_MAX of %0d",
                      t,
                      lane.fills_out[t],
                      cfg.mshr_max[t]
                      ));
      end
      if (lane.fills_out[t] > cfg.mshr_min[t]) above_min += lane.fills_out[t] - cfg.mshr_min[t];
      total += lane.fills_out[t];
    end
    if (reserved <= MSHRS && above_min > MSHRS - reserved) begin
      tb_log::error($sformatf(
                    "tenants above their minimum hold %0d fills, the shared pool is %0d",
                    above_min,
                    MSHRS - reserved
                    ));
    end
    if (total > MSHRS)
      tb_log::error($sformatf("%0d fills in flight, more than %0d MSHRs", total, MSHRS));
    if (lane.writes_out > WBB_ENTRIES) begin
      tb_log::error(
          $sformatf(
          "%0d write-backs in flight, more than %0d buffer entries", lane.writes_out, WBB_ENTRIES));
    end
  endfunction

  function void observe_flip_request();
    flip_job job;
    if (!bus.m_flip_req_fire) return;
    if (bus.m_flip_req_refused) begin
      flip_refusals++;
      tb_log::count("bank flip requests refused");
      return;
    end
    flip_requests++;
    tb_log::count("bank flip requests");
    if (!lane.device_pages.exists(bus.m_flip_req_page)) begin
      tb_log::error($sformatf(
                    "bank asked to flip page %07h, which is host-biased", bus.m_flip_req_page));
    end
    job = new();
    job.page = bus.m_flip_req_page;
    job.tenant = bus.m_flip_req_tenant;
    job.to_dev = 1'b0;
    job.from_bank = 1'b1;
    flip_jobs.push_back(job);
  endfunction

  // A bank request whose tenant already has a flip of another page waiting
  function bit other_flip_waiting(logic [PAGE_W-1:0] page, tenant_t tenant);
    foreach (flip_jobs[i]) begin
      if (flip_jobs[i].from_bank && flip_jobs[i].tenant == tenant && flip_jobs[i].page != page) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void start_flip(logic [PAGE_W-1:0] page, bit to_dev, bit fail_read = 1'b0,
                           bit fail_write = 1'b0);
    flip_job job;
    job = new();
    job.page = page;
    job.to_dev = to_dev;
    job.fail_read = fail_read;
    job.fail_write = fail_write;
    flip_jobs.push_back(job);
  endfunction

  function void send_flip_probes(bit to_dev);
    line_t lines[$];
    page_lines(flip_now.page, lines);
    flip_probes.delete();
    foreach (lines[i]) begin
      flip_probes.push_back(try_probe(to_dev ? OP_PRB_FLIP_DEV : OP_PRB_FLIP_HOST, lines[i]));
    end
    tb_log::count("flip probes", lines.size());
    flip_done_base = probe_done_seen;
    flip_state = FLIP_DRAIN;
  endfunction

  function bit flip_busy();
    return flip_state != FLIP_IDLE || flip_jobs.size() != 0;
  endfunction

  function bit fenced(line_t line);
    return flip_state != FLIP_IDLE && flip_now != null && page_of(line) == flip_now.page;
  endfunction

  // Lines of a page that belong to this bank
  function void page_lines(logic [PAGE_W-1:0] page, ref line_t lines[$]);
    line_t line;
    lines.delete();
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      line = {page, i[LINE_IN_PAGE_W-1:0]};
      if (bank_of(line) == bank_id[BANK_W-1:0]) lines.push_back(line);
    end
  endfunction

  function void drive_flip();
    bit all_done;
    bus.flip_wake = 1'b0;
    bus.flip_wake_failed = 1'b0;
    bus.flip_req_ready = flip_auto && chance(70);
    bus.flip_req_refused = bus.flip_req_ready && bus.flip_req_valid_now === 1'b1 && refuse_other &&
        other_flip_waiting(bus.flip_req_page_now, bus.flip_req_tenant_now);
    case (flip_state)
      FLIP_IDLE: begin
        if (flip_jobs.size() != 0 && !flip_hold) begin
          flip_now = flip_jobs.pop_front();
          flip_now.fail_read |= read_fails.exists(flip_now.page);
          flip_now.fail_write |= write_fails.exists(flip_now.page);
          flip_state = FLIP_FENCE;
          flip_wait = fence_delay;
          fence_up_cycle = cycle;
          tb_log::info($sformatf(
                       "flip of page %07h to %s bias starts",
                       flip_now.page,
                       flip_now.to_dev ? "device" : "host"
                       ));
        end
      end
      FLIP_FENCE: begin
        if (flip_wait != 0) begin
          flip_wait--;
        end else if (flip_now.fail_read) begin
          flip_now.failed = 1'b1;
          flip_state = FLIP_TABLE;
          flip_wait = table_delay;
        end else begin
          send_flip_probes(flip_now.to_dev);
        end
      end
      FLIP_DRAIN: begin
        // Other probes may be in flight, so the count is taken from the start of this flip
        all_done = probe_done_seen - flip_done_base >= flip_probes.size();
        foreach (flip_probes[i]) if (!flip_probes[i].accepted) all_done = 1'b0;
        if (all_done && flip_now.fail_write && !flip_now.redrain) begin
          flip_now.failed  = 1'b1;
          flip_now.redrain = 1'b1;
          send_flip_probes(!flip_now.to_dev);
        end else if (all_done) begin
          if (!flip_now.failed) begin
            if (flip_now.to_dev) lane.device_pages[flip_now.page] = 1'b1;
            else if (lane.device_pages.exists(flip_now.page))
              lane.device_pages.delete(flip_now.page);
          end
          flip_state = FLIP_TABLE;
          flip_wait  = table_delay;
        end
      end
      default: begin
        if (flip_wait != 0) begin
          flip_wait--;
        end else begin
          bus.flip_wake = 1'b1;
          bus.flip_wake_failed = flip_now.failed;
          flip_state = FLIP_IDLE;
          flips_done++;
          if (flip_now.failed) flips_failed++;
          wake_cycle = cycle;
          tb_log::count(flip_now.failed ? "flips failed" : "flips done");
        end
      end
    endcase
    bus.fence_valid = flip_state != FLIP_IDLE;
    bus.fence_page = flip_now != null ? flip_now.page : '0;
    bus.flip_wake_to_device = flip_now != null && flip_now.to_dev;
  endfunction

  function void drive();
    akm_lane_rsp_t rsp;
    akm_snoop_done_t done;
    line_t line;

    drive_flip();

    bus.cfg = cfg;
    if (presented == null) presented = next_request();
    bus.req_valid = presented != null;
    bus.req = presented != null ? presented.pack() : '0;

    bus.grant_ready = chance(grant_ready_pct);
    bus.snoop_ready = chance(snoop_ready_pct);
    bus.goack_valid = host.next_goack(line);
    if (!bus.goack_valid && stray_goacks != 0) begin
      bus.goack_valid = 1'b1;
      line = stray_goack_line;
      stray_goacks--;
      expected_host_unexpected++;
    end
    bus.goack_line = line;
    bus.snoop_done_valid = host.next_answer(done);
    bus.snoop_done = done;

    drive_query();

    bus.lane_req_ready = lane_ready();
    bus.lane_rsp_valid = lane.respond(cycle, rsp);
    bus.lane_rsp = rsp;
    if (bus.lane_rsp_valid && rsp.write && rsp.err) note_wb_error(int'(rsp.tag[WBB_W-1:0]));
  endfunction

  virtual function bit lane_ready();
    return lane.ready(bus.lane_req_valid_now, bus.lane_req_write_now);
  endfunction

  // A line that nobody has written can have no buffer entry. The model is asked only about
  // lines it knows, because asking adds the line to the read-back.
  function bit never_written(line_t line);
    if (lane.writes_of(line) != 0) return 1'b0;
    if (!model.known(line)) return 1'b1;
    return model.newest(line) == 0 && !model.excl(line);
  endfunction

  // The query goes out before the lane answers in this cycle, so a write the lane holds now
  // still has its entry in the query cycle, even if its B is driven in the same cycle
  function void drive_query();
    buffer_query query;
    int unsigned roll;
    if (query_q.size() != 0) begin
      query = query_q.pop_front();
    end else begin
      query = new();
      if (query_pct != 0 && chance(query_pct)) begin
        roll = $urandom_range(99);
        query.valid = 1'b1;
        if (roll < 70 && dev_lines.size() != 0) query.line = dev_lines[pick(dev_lines.size())];
        else if (roll < 85 && ro_lines.size() != 0) query.line = ro_lines[pick(ro_lines.size())];
        else query.line = bank_line($urandom_range(BANK_SETS - 1), $urandom_range(9000, 8000));
      end
    end
    if (query.valid && lane.busy(query.line, 1'b1)) begin
      query.must_busy = 1'b1;
      query.why = {query.why, " (the lane holds its write)"};
    end
    if (query.valid && never_written(query.line)) begin
      query.must_idle = 1'b1;
      query.why = {query.why, " (never written)"};
    end
    bus.wbb_query_valid = query.valid;
    bus.wbb_query_line  = query.valid ? query.line : '0;
    query_sent.push_back(query);
  endfunction

  function void check_query(buffer_query query);
    bit busy;
    if ($isunknown(bus.m_wbb_busy)) begin
      tb_log::error("wbb.busy is unknown");
      return;
    end
    busy = bus.m_wbb_busy;
    if (query.directed) directed_left--;
    if (!query.valid) begin
      if (busy) tb_log::error("wbb.busy high with no query in the cycle before");
      return;
    end
    queries_checked++;
    if (busy) queries_busy++;
    if (query.must_busy && !busy) begin
      tb_log::error($sformatf("wbb.busy low for line %08h%s", query.line, query.why));
    end
    if (query.must_idle && busy) begin
      tb_log::error($sformatf("wbb.busy high for line %08h%s", query.line, query.why));
    end
  endfunction

  // Directed query with the answer the test expects (1 or 0), or -1 to leave it to the rules
  // above
  function void query_buffer(line_t line, int expect_busy, string why = "");
    buffer_query query;
    query = new();
    query.valid = 1'b1;
    query.line = line;
    query.directed = 1'b1;
    query.must_busy = expect_busy == 1;
    query.must_idle = expect_busy == 0;
    if (why != "") query.why = {" (", why, ")"};
    directed_left++;
    query_q.push_back(query);
  endfunction

  task automatic wait_queries(int unsigned limit = 1000);
    longint unsigned start;
    start = cycle;
    while (directed_left != 0) begin
      if (cycle - start > limit) begin
        tb_log::error($sformatf("%0d buffer queries unanswered", directed_left));
        return;
      end
      tick();
    end
  endtask

  // Device requests
  function int find_tag(int unsigned port, bit write);
    int unsigned start;
    int unsigned tag;
    start = $urandom_range(DEV_TAGS - 1);
    for (int i = 0; i < DEV_TAGS; i++) begin
      tag = (start + i) % DEV_TAGS;
      if (write ? wr_slot[port][tag] == null : rd_slot[port][tag] == null) return tag;
    end
    return -1;
  endfunction

  function bank_op try_device(bit write, int unsigned port, line_t line, tenant_t tenant,
                              be_t be = FULL_BE, data_t data = '0);
    bank_op op;
    int tag;
    tag = find_tag(port, write);
    if (tag < 0) return null;
    op = new(write ? OP_DEV_WR : OP_DEV_RD, port, line, tenant, tag, write ? be : '0,
             write ? data : '0);
    if (write) wr_slot[port][tag] = op;
    else rd_slot[port][tag] = op;
    dev_out++;
    push(op);
    return op;
  endfunction

  function void push(bank_op op);
    op.issue_cycle = cycle;
    if (port_arbiter && op.is_device()) port_q[op.src].push_back(op);
    else issue_q.push_back(op);
  endfunction

  // Host and probe requests are never held by tenant. While the bank has room
  // only for probes, the first probe goes ahead of the rest, as from the
  // crossbar's own probe queue.
  function bank_op next_request();
    int unsigned port;
    bank_op op;
    if (bus.probe_only_now === 1'b1 && !ignore_probe_only) begin
      foreach (issue_q[i]) begin
        if (issue_q[i].is_probe()) begin
          op = issue_q[i];
          issue_q.delete(i);
          return op;
        end
      end
      return null;
    end
    if (issue_q.size() != 0) return issue_q.pop_front();
    for (int i = 0; i < NUM_DEV_PORTS; i++) begin
      port = (port_pointer + i) % NUM_DEV_PORTS;
      if (port_q[port].size() != 0 && bus.hold_now[port_q[port][0].tenant] !== 1'b1) begin
        port_pointer = (port + 1) % NUM_DEV_PORTS;
        return port_q[port].pop_front();
      end
    end
    return null;
  endfunction

  function int unsigned port_waiting();
    int unsigned count;
    count = 0;
    foreach (port_q[p]) count += port_q[p].size();
    return count;
  endfunction

  function bank_op try_probe(akm_op_e kind, line_t line);
    bank_op op;
    op = new(kind, SRC_PROBE, line, '0);
    push(op);
    return op;
  endfunction

  function void make_traffic();
    line_t line;
    bank_op op;
    bit write;
    int unsigned port;
    tenant_t tenant;
    if (dev_active && dev_ops_issued < dev_ops_target && issue_q.size() < 4 && chance(
            dev_pct
        )) begin
      port   = pick(NUM_DEV_PORTS);
      tenant = tenant_t'($urandom_range(dev_tenant_hi, dev_tenant_lo));
      if (ro_lines.size() != 0 && chance(ro_pct)) begin
        op = try_device(1'b0, port, ro_lines[pick(ro_lines.size())], tenant);
      end else begin
        line = dev_lines[pick(dev_lines.size())];
        write = chance(write_pct);
        op = try_device(write, port, line, tenant, chance(full_pct) ? FULL_BE : random_be(),
                        random_data());
      end
      if (op != null) dev_ops_issued++;
    end
    if (host_active) host.make_traffic();
    if (dev_active && probe_pct != 0 && chance(probe_pct) && dev_lines.size() != 0) begin
      line = dev_lines[pick(dev_lines.size())];
      if (chance(50)) void'(try_probe(OP_PRB_FLUSH_LINE, line));
      else void'(try_probe(OP_PRB_FLUSH_WAY, way_probe_line(bank_set_of(line), pick(BANK_WAYS))));
    end
  endfunction

  function bit idle();
    return issue_q.size() == 0 && port_waiting() == 0 && presented == null && dev_out == 0 &&
        host.idle() && !flip_busy() &&
        lane.outstanding.size() == 0 && probe_done_seen == probes_accepted &&
        model.pending_count() == 0;
  endfunction

  function void dump_state();
    $display(
        "state: issue queue %0d, presented %s, device outstanding %0d, host outstanding %0d, goacks %0d, snoops %0d, lane %0d, probes %0d/%0d, model pending %0d",
        issue_q.size(), presented == null ? "none" : presented.describe(), dev_out,
        host.outstanding, host.goacks.size(), host.snoops_waiting(), lane.outstanding.size(),
        probe_done_seen, probes_accepted, model.pending_count());
    for (int p = 0; p < NUM_DEV_PORTS; p++) begin
      for (int t = 0; t < DEV_TAGS; t++) begin
        if (rd_slot[p][t] != null && rd_slot[p][t].accepted)
          $display("  waiting: %s", rd_slot[p][t].describe());
        if (wr_slot[p][t] != null && wr_slot[p][t].accepted)
          $display("  waiting: %s", wr_slot[p][t].describe());
      end
    end
    foreach (host.inflight[line]) $display("  host waiting: %s", host.inflight[line].describe());
    foreach (lane.outstanding[i]) begin
      $display("  lane %s line %08h since %0d", lane.outstanding[i].write ? "write" : "read",
               lane.outstanding[i].line, lane.outstanding[i].accept_cycle);
    end
  endfunction

  // Waiting, from the test sequences (at the rising edge)
  task automatic tick(int unsigned count = 1);
    repeat (count) @(posedge bus.clk);
  endtask

  task automatic dev_read(output bank_op op, input int unsigned port, input line_t line,
                          input tenant_t tenant = 0);
    op = try_device(1'b0, port, line, tenant);
    while (op == null) begin
      tick();
      op = try_device(1'b0, port, line, tenant);
    end
  endtask

  task automatic dev_write(output bank_op op, input int unsigned port, input line_t line,
                           input be_t be, input data_t data, input tenant_t tenant = 0);
    op = try_device(1'b1, port, line, tenant, be, data);
    while (op == null) begin
      tick();
      op = try_device(1'b1, port, line, tenant, be, data);
    end
  endtask

  task automatic wait_op(bank_op op, int unsigned limit = 20000);
    longint unsigned start;
    start = cycle;
    while (!op.answered) begin
      if (cycle - start > limit) begin
        tb_log::error($sformatf("no answer within %0d cycles: %s", limit, op.describe()));
        dump_state();
        return;
      end
      tick();
    end
  endtask

  task automatic wait_accepted(bank_op op, int unsigned limit = 5000);
    longint unsigned start;
    start = cycle;
    while (!op.accepted) begin
      if (cycle - start > limit) begin
        tb_log::error($sformatf("not accepted within %0d cycles: %s", limit, op.describe()));
        dump_state();
        return;
      end
      tick();
    end
  endtask

  // The bank offers a snoop (held there while the test keeps snoop_ready low)
  task automatic wait_snoop_offered(string what, int unsigned limit = 2000);
    longint unsigned start;
    start = cycle;
    while (!snoop_offered) begin
      if (cycle - start > limit) begin
        tb_log::error($sformatf("%s: no snoop offered within %0d cycles", what, limit));
        return;
      end
      tick();
    end
  endtask

  task automatic wait_host(line_t line, int unsigned limit = 20000);
    longint unsigned start;
    start = cycle;
    while (host.busy(
        line
    ) || host.outbox.size() != 0) begin
      if (cycle - start > limit) begin
        tb_log::error($sformatf(
                      "host request to line %08h not complete within %0d cycles", line, limit));
        dump_state();
        return;
      end
      tick();
    end
  endtask

  // The testbench cannot see a write-back while it is still in the bank's buffer, so a test
  // that counts write-backs waits for this one to reach the lane first
  task automatic wait_write_back(line_t line, int unsigned count, int unsigned limit = 1000);
    longint unsigned start;
    start = cycle;
    while (lane.writes_of(line) < count && cycle - start < limit) tick();
  endtask

  task automatic wait_idle(string what, int unsigned limit = 100000);
    longint unsigned start;
    start = cycle;
    tick(2);
    while (!idle()) begin
      if (cycle - start > limit) begin
        tb_log::error($sformatf("%s: not idle after %0d cycles", what, limit));
        dump_state();
        return;
      end
      tick();
    end
  endtask

  task automatic wait_probes(int unsigned limit = 20000);
    longint unsigned start;
    start = cycle;
    while (probe_done_seen != probes_accepted || presented != null || issue_q.size() != 0) begin
      if (cycle - start > limit) begin
        tb_log::error(
            $sformatf(
            "probe_done %0d of %0d after %0d cycles", probe_done_seen, probes_accepted, limit));
        return;
      end
      tick();
    end
  endtask

  // Wait until a lane count stops moving
  task automatic settle(int unsigned quiet = 300, int unsigned limit = 5000);
    int unsigned fills;
    int unsigned writes;
    int unsigned still;
    longint unsigned start;
    start = cycle;
    still = 0;
    while (still < quiet && cycle - start < limit) begin
      fills  = lane.total_fills;
      writes = lane.total_writes;
      tick();
      if (fills == lane.total_fills && writes == lane.total_writes && issue_q.size() == 0 &&
          presented == null) begin
        still++;
      end else begin
        still = 0;
      end
    end
  endtask

  // The reset is applied from step; this waits until it has been released
  task automatic do_reset(int unsigned length = 10);
    reset_left = length;
    tick();
    while (reset_left != 0 || bus.rst_n !== 1'b1) tick();
  endtask

  task automatic wait_init();
    longint unsigned start;
    start = cycle;
    while (!init_seen) begin
      if (cycle - start > 4 * BANK_SETS + 2000) begin
        tb_log::error("init_done never rose");
        return;
      end
      tick();
    end
  endtask

  // Every line the test touched is read back and compared with the model
  task automatic readback();
    line_t lines[$];
    bank_op op;
    int unsigned port;
    lane.flaky_pct = 0;
    foreach (model.versions[line]) lines.push_back(line);
    port = 0;
    foreach (lines[i]) begin
      dev_read(op, port, lines[i], tenant_t'(port));
      port = (port + 1) % NUM_DEV_PORTS;
    end
    tb_log::count("read-back lines", lines.size());
  endtask

  function void final_checks();
    int unsigned asked;
    int unsigned counted;
    asked   = 0;
    counted = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (hits[t] + misses[t] != requests[t]) begin
        tb_log::error($sformatf(
                      "tenant %0d: %0d requests but %0d hit and %0d miss pulses",
                      t,
                      requests[t],
                      hits[t],
                      misses[t]
                      ));
      end
      asked += requests[t];
      counted += hits[t] + misses[t];
    end
    if (probe_done_seen != probes_accepted) begin
      tb_log::error($sformatf(
                    "%0d probes accepted, %0d probe_done pulses", probes_accepted, probe_done_seen
                    ));
    end
    foreach (lane.failures[i]) begin
      tb_log::error($sformatf(
                    "failed lane %s of line %08h was never reported as a fault",
                    lane.failures[i].write ? "write" : "fill",
                    lane.failures[i].line
                    ));
    end
    if (flip_requests != 0 && host_bias_faults == 0) begin
      tb_log::error($sformatf(
                    "%0d HOST_BIAS faults but %0d flip requests", host_bias_faults, flip_requests));
    end
    if (host_unexpected_faults != expected_host_unexpected) begin
      tb_log::error($sformatf(
                    "%0d HOST_UNEXPECTED faults, expected %0d",
                    host_unexpected_faults,
                    expected_host_unexpected
                    ));
    end
    if (queries_checked != 0) begin
      tb_log::info($sformatf(
                   "%0d buffer queries checked, %0d answered busy", queries_checked, queries_busy));
    end
    tb_log::info($sformatf(
                 "requests %0d, hit and miss pulses %0d, probes %0d, lane fills %0d, lane writes %0d, peak write-backs %0d",
                 asked,
                 counted,
                 probes_accepted,
                 lane.total_fills,
                 lane.total_writes,
                 lane.writes_peak
                 ));
  endfunction

  virtual task automatic run_test();
    tb_log::error($sformatf("unknown test %s", test_name));
  endtask

  task automatic run();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rand_dev";
    void'($value$plusargs("CYCLES=%d", cycle_limit));
    tb_log::tracing = $value$plusargs("TRACE=%h", tb_log::trace_line);
    tb_log::info($sformatf("test %s, bank %0d", test_name, bank_id));
    bus.rst_n = 1'b0;
    drive_idle();
    do_reset();
    run_test();
    wait_idle("end of test");
    host_active = 1'b0;
    dev_active = 1'b0;
    host.mod_pct = 0;
    host.drop_pct = 0;
    readback();
    wait_idle("read-back");
    final_checks();
    tb_log::report();
    if (tb_log::errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", tb_log::errors);
  endtask
endclass
