// Cache bank testbench top: one bank, its channels and the class environment
module tb_bank;
  timeunit 1ns; timeprecision 1ps;
  import akm_pkg::*;
  import tb_bank_pkg::*;

  localparam int unsigned BANK_ID = 2;

  logic clk;

  tb_bank_bus_if bus (.clk(clk));
  akm_cfg_if cfg_if ();
  akm_line_req_if req_if ();
  akm_bank_hold_if hold_if ();
  akm_dev_rsp_if dev_rsp_if ();
  akm_host_bank_if host_if ();
  akm_lane_if lane_if ();
  akm_wbb_query_if wbb_if ();
  akm_bank_stat_if stat_if ();
  akm_fault_if fault_if ();
  akm_flip_if flip_if ();

  // Testbench drives
  assign cfg_if.cfg = bus.cfg;
  assign req_if.valid = bus.req_valid;
  assign req_if.req = bus.req;
  assign host_if.grant_ready = bus.grant_ready;
  assign host_if.snoop_ready = bus.snoop_ready;
  assign host_if.snoop_done_valid = bus.snoop_done_valid;
  assign host_if.snoop_done = bus.snoop_done;
  assign host_if.goack_valid = bus.goack_valid;
  assign host_if.goack_line = bus.goack_line;
  assign lane_if.req_ready = bus.lane_req_ready;
  assign lane_if.busy = '0;
  assign lane_if.rsp_valid = bus.lane_rsp_valid;
  assign lane_if.rsp = bus.lane_rsp;
  assign wbb_if.valid = bus.wbb_query_valid;
  assign wbb_if.line = bus.wbb_query_line;
  assign flip_if.fence_valid = bus.fence_valid;
  assign flip_if.fence_page = bus.fence_page;
  assign flip_if.wake = bus.flip_wake;
  assign flip_if.wake_failed = bus.flip_wake_failed;
  assign flip_if.wake_to_device = bus.flip_wake_to_device;
  assign flip_if.req_refused = bus.flip_req_refused;
  assign flip_if.req_ready = bus.flip_req_ready;
  assign bus.lane_req_valid_now = lane_if.req_valid;
  assign bus.lane_req_write_now = lane_if.req.write;
  assign bus.snoop_valid_now = host_if.snoop_valid;
  assign bus.grant_valid_now = host_if.grant_valid;
  assign bus.hold_now = hold_if.hold;
  assign bus.probe_only_now = hold_if.probe_only;
  assign bus.flip_req_valid_now = flip_if.req_valid;
  assign bus.flip_req_page_now = flip_if.req_page;
  assign bus.flip_req_tenant_now = flip_if.req_tenant;
  assign bus.wb_next_valid_now = u_bank.u_pipe.u_wbb.issue_next_valid;
  assign bus.wb_next_idx_now = u_bank.u_pipe.u_wbb.issue_next_idx;
  assign bus.lane_queue_next_now = int'(u_bank.lane_count) + int'(u_bank.lane_push) +
      int'(u_bank.wb_issue_take);

  akm_bank #(
      .BANK_ID(BANK_ID)
  ) u_bank (
      .clk(clk),
      .rst_n(bus.rst_n),
      .cfg(cfg_if),
      .req(req_if),
      .hold(hold_if),
      .dev_rsp(dev_rsp_if),
      .host(host_if),
      .lane(lane_if),
      .wbb(wbb_if),
      .stat(stat_if),
      .fault(fault_if),
      .flip(flip_if)
  );

  // Channel monitor
  always_ff @(posedge clk) begin
    bus.m_reset_edge <= !bus.rst_n;
    bus.m_after_reset_edge <= bus.m_reset_edge;
    bus.m_req_fire <= req_if.valid && req_if.ready;
    bus.m_req <= req_if.req;
    bus.m_rd_valid <= dev_rsp_if.rd_valid;
    bus.m_wr_valid <= dev_rsp_if.wr_valid;
    for (int p = 0; p < NUM_DEV_PORTS; p++) begin
      bus.m_rd[p] <= dev_rsp_if.rd[p];
      bus.m_wr[p] <= dev_rsp_if.wr[p];
    end
    bus.m_grant_valid <= host_if.grant_valid;
    bus.m_grant_fire <= host_if.grant_valid && host_if.grant_ready;
    bus.m_grant <= host_if.grant;
    bus.m_snoop_valid <= host_if.snoop_valid;
    bus.m_snoop_fire <= host_if.snoop_valid && host_if.snoop_ready;
    bus.m_snoop <= host_if.snoop;
    bus.m_lane_valid <= lane_if.req_valid;
    bus.m_lane_fire <= lane_if.req_valid && lane_if.req_ready;
    bus.m_lane_req <= lane_if.req;
    bus.m_hit <= stat_if.hit;
    bus.m_miss <= stat_if.miss;
    bus.m_stat_tenant <= stat_if.tenant;
    bus.m_probe_done <= stat_if.probe_done;
    bus.m_init_done <= stat_if.init_done;
    bus.m_fault_valid <= fault_if.valid;
    bus.m_fault <= fault_if.fault;
    bus.m_wbb_busy <= wbb_if.busy;
    bus.m_flip_req_fire <= flip_if.req_valid && flip_if.req_ready;
    bus.m_flip_req_refused <= flip_if.req_refused;
    bus.m_flip_req_page <= flip_if.req_page;
    bus.m_flip_req_tenant <= flip_if.req_tenant;
  end

  // Handshake rules on the bank's own outputs
  akm_handshake_chk #(
      .WIDTH($bits(akm_host_grant_t))
  ) u_grant_chk (
      .clk(clk),
      .rst_n(bus.rst_n),
      .valid(host_if.grant_valid),
      .ready(host_if.grant_ready),
      .payload(host_if.grant)
  );

  akm_handshake_chk #(
      .WIDTH($bits(akm_d2h_snp_t))
  ) u_snoop_chk (
      .clk(clk),
      .rst_n(bus.rst_n),
      .valid(host_if.snoop_valid),
      .ready(host_if.snoop_ready),
      .payload(host_if.snoop)
  );

  akm_handshake_chk #(
      .WIDTH($bits(akm_lane_req_t))
  ) u_lane_chk (
      .clk(clk),
      .rst_n(bus.rst_n),
      .valid(lane_if.req_valid),
      .ready(lane_if.req_ready),
      .payload(lane_if.req)
  );

  // Outputs that have no handshake must still be known out of reset
  known_outputs :
  assert property (@(posedge clk) disable iff (!bus.rst_n) !$isunknown(
      {
        dev_rsp_if.rd_valid,
        dev_rsp_if.wr_valid,
        host_if.grant_valid,
        host_if.snoop_valid,
        lane_if.req_valid,
        stat_if.hit,
        stat_if.miss,
        stat_if.probe_done,
        stat_if.init_done,
        fault_if.valid,
        wbb_if.busy,
        flip_if.req_valid,
        req_if.ready
      }
  ))
  else $error("bank output is X out of reset");

  // S0 keeps the slot behind a fill, a replay or a park pass free of requests.
  // The op in S1 is classed by its own flags, not by the writer bit that S0
  // derived from them.
  slot_after_writer :
  assert property (@(posedge clk) disable iff (!bus.rst_n)
      u_bank.u_pipe.s1.valid && (u_bank.u_pipe.s1.fill || u_bank.u_pipe.s1.replay
          || u_bank.u_pipe.s1.park)
      |-> !(u_bank.u_pipe.s0.valid && u_bank.u_pipe.s0.kind == akm_bank_pkg::PIPE_REQUEST))
  else $error("request in the slot after a fill, replay or park pass");

  always_ff @(posedge clk) begin
    if (!bus.rst_n) begin
      bus.park_pass_with_req <= 0;
    end else if (u_bank.u_pipe.s1.valid && u_bank.u_pipe.s1.park && req_if.valid) begin
      bus.park_pass_with_req <= bus.park_pass_with_req + 1;
    end
  end

  // Write-back issue order
  // While every offered write-back is taken, the buffer issues round-robin by
  // entry, so an entry that stays issuable never sees another entry issue twice
  // before it. A cycle in which an offer is not taken (the lane refused it, or
  // a claim or a buffer read held it back) starts every wait again.
  logic [WBB_ENTRIES-1:0] wb_waiting;
  logic [WBB_ENTRIES-1:0][WBB_ENTRIES-1:0] wb_passed;
  logic wb_fire;
  logic wb_missed;
  int wb_issued;

  assign wb_fire = u_bank.u_pipe.u_wbb.issue_valid && u_bank.u_pipe.u_wbb.issue_take;
  assign wb_missed = u_bank.u_pipe.u_wbb.issue_candidate_valid && !wb_fire;
  assign wb_issued = int'(u_bank.u_pipe.u_wbb.issue_idx);

  always_ff @(posedge clk) begin
    if (!bus.rst_n || wb_missed) begin
      wb_waiting <= '0;
      wb_passed  <= '0;
    end else begin
      for (int entry = 0; entry < WBB_ENTRIES; entry++) begin
        wb_waiting[entry] <= u_bank.u_pipe.u_wbb.issuable[entry];
        if (!u_bank.u_pipe.u_wbb.issuable[entry]) begin
          wb_passed[entry] <= '0;
        end
      end
      if (wb_fire) begin
        for (int entry = 0; entry < WBB_ENTRIES; entry++) begin
          if (wb_waiting[entry] && u_bank.u_pipe.u_wbb.issuable[entry] && entry != wb_issued) begin
            wb_round_robin :
            assert (!wb_passed[entry][wb_issued])
            else $error("write-back entry %0d issued twice while entry %0d waited", wb_issued, entry);
            wb_passed[entry][wb_issued] <= 1'b1;
          end
        end
        wb_waiting[wb_issued] <= 1'b0;
        wb_passed[wb_issued]  <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!bus.rst_n) begin
      bus.wb_long_waits <= 0;
    end else if (wb_fire && $countones(wb_passed[wb_issued]) >= 8) begin
      bus.wb_long_waits <= bus.wb_long_waits + 1;
    end
  end

  // Wait from an entry's first offer to its acceptance, while it stays ready
  int unsigned wb_offer_age[WBB_ENTRIES];

  always_ff @(posedge clk) begin
    int unsigned longest;
    if (!bus.rst_n) begin
      bus.wb_offer_wait_max <= 0;
      for (int entry = 0; entry < WBB_ENTRIES; entry++) wb_offer_age[entry] <= 0;
    end else begin
      longest = bus.wb_offer_wait_max;
      for (int entry = 0; entry < WBB_ENTRIES; entry++) begin
        if (wb_offer_age[entry] > longest) longest = wb_offer_age[entry];
        if (!u_bank.u_pipe.u_wbb.issuable[entry] || (wb_fire && wb_issued == entry)) begin
          wb_offer_age[entry] <= 0;
        end else if (wb_offer_age[entry] != 0 || (u_bank.u_pipe.u_wbb.issue_valid &&
                                                   int'(u_bank.u_pipe.u_wbb.issue_idx) == entry)) begin
          wb_offer_age[entry] <= wb_offer_age[entry] + 1;
        end
      end
      bus.wb_offer_wait_max <= longest;
    end
  end

  // One lookup per cycle gives at most one hit or miss
  one_stat_pulse :
  assert property (@(posedge clk) disable iff (!bus.rst_n) !(stat_if.hit && stat_if.miss))
  else $error("hit and miss in one cycle");

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  tb_tests env;

  initial begin
    env = new(bus, BANK_ID);
    env.run();
    $finish;
  end

  always @(negedge clk) begin
    if (env != null) env.step();
  end

endmodule
