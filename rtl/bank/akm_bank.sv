// One cache bank with its miss tracking and snoop-filter slice. The pipeline
// does every lookup and decision; this level queues GoAcks and snoop results
// on their way in, grants and snoops on their way out, and merges fill reads
// and write-backs onto the lane.
module akm_bank
  import akm_pkg::*;
  import akm_bank_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input logic                 clk,
    input logic                 rst_n,
          akm_cfg_if.unit       cfg,
          akm_line_req_if.dst   req,
          akm_bank_hold_if.bank hold,
          akm_dev_rsp_if.bank   dev_rsp,
          akm_host_bank_if.bank host,
          akm_lane_if.bank      lane,
          akm_wbb_query_if.bank wbb,
          akm_bank_stat_if.bank stat,
          akm_fault_if.src      fault,
          akm_flip_if.bank      flip
);

  localparam int unsigned GRANT_COUNT_W = $clog2(GRANT_DEPTH + 1);
  localparam int unsigned LANE_COUNT_W = $clog2(LANE_OUT_DEPTH + 1);
  localparam int unsigned SNOOP_QUEUE_COUNT_W = $clog2(SNOOPS_MAX + 1);
  localparam int unsigned GOACK_DEPTH = 2;

  logic init_done;

  logic goack_valid;
  logic [LINE_ADDR_W-1:0] goack_line;
  logic goack_take;
  logic snoop_done_valid;
  akm_snoop_done_t snoop_done;
  logic snoop_done_take;

  logic [GRANT_COUNT_W-1:0] grant_count;
  logic grant_push;
  akm_host_grant_t grant;

  logic [NUM_DEV_PORTS-1:0] rd_valid;
  akm_rd_rsp_t rd_rsp;
  logic [NUM_DEV_PORTS-1:0] wr_valid;
  akm_wr_rsp_t wr_rsp;

  logic fill_req_valid;
  logic [MSHR_W-1:0] fill_req_idx;
  logic [LINE_ADDR_W-1:0] fill_req_line;
  logic [TENANT_W-1:0] fill_req_tenant;
  logic fill_req_bias_only;
  logic fill_req_take;
  logic wb_issue_valid;
  logic [WBB_W-1:0] wb_issue_idx;
  logic [LINE_ADDR_W-1:0] wb_issue_line;
  logic [TENANT_W-1:0] wb_issue_tenant;
  logic wb_issue_take;
  logic [DATA_W-1:0] wbb_read_data;

  logic snoop_req_valid;
  akm_d2h_snp_t snoop_req;
  logic snoop_req_take;

  logic stat_hit;
  logic stat_miss;
  logic [TENANT_W-1:0] stat_tenant;
  logic probe_done_now;
  logic probe_done_ack;
  logic pipe_fault_valid;
  akm_fault_t pipe_fault;

  // Queue status, watched by the checker
  logic goack_queue_ready;
  logic [$clog2(GOACK_DEPTH+1)-1:0] goack_queue_count;
  logic snoop_done_queue_ready;
  logic [SNOOP_QUEUE_COUNT_W-1:0] snoop_done_queue_count;
  logic grant_queue_ready;
  logic lane_queue_ready;

  // The pipeline's configuration is taken into flops here, because the victim
  // choice and the MSHR quota would otherwise start from the control unit's
  // registers on the far side of the crossbar. A write takes effect one cycle
  // later. The copies load in every cycle, reset included, so they are known
  // from the first reset edge on.
  logic [NUM_TENANTS-1:0][BANK_WAYS-1:0] way_mask;
  logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] mshr_min;
  logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] mshr_max;
  logic [LINE_ADDR_W-1:0] flush_lo;
  logic [LINE_ADDR_W-1:0] flush_hi;

  always_ff @(posedge clk) begin
    way_mask <= cfg.cfg.way_mask;
    mshr_min <= cfg.cfg.mshr_min;
    mshr_max <= cfg.cfg.mshr_max;
    flush_lo <= cfg.cfg.flush_lo;
    flush_hi <= cfg.cfg.flush_hi;
  end

  akm_bank_pipe #(
      .BANK_ID(BANK_ID)
  ) u_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .way_mask(way_mask),
      .mshr_min(mshr_min),
      .mshr_max(mshr_max),
      .flush_lo(flush_lo),
      .flush_hi(flush_hi),
      .init_done(init_done),
      .req_valid(req.valid),
      .req_ready(req.ready),
      .req(req.req),
      .goack_valid(goack_valid),
      .goack_line(goack_line),
      .goack_take(goack_take),
      .snoop_done_valid(snoop_done_valid),
      .snoop_done(snoop_done),
      .snoop_done_take(snoop_done_take),
      .grant_count(grant_count),
      .grant_push(grant_push),
      .grant(grant),
      .rd_valid(rd_valid),
      .rd_rsp(rd_rsp),
      .wr_valid(wr_valid),
      .wr_rsp(wr_rsp),
      .lane_busy(lane.busy),
      .fill_req_valid(fill_req_valid),
      .fill_req_idx(fill_req_idx),
      .fill_req_line(fill_req_line),
      .fill_req_tenant(fill_req_tenant),
      .fill_req_bias_only(fill_req_bias_only),
      .fill_req_take(fill_req_take),
      .wb_issue_valid(wb_issue_valid),
      .wb_issue_idx(wb_issue_idx),
      .wb_issue_line(wb_issue_line),
      .wb_issue_tenant(wb_issue_tenant),
      .wb_issue_take(wb_issue_take),
      .wbb_read_data(wbb_read_data),
      .lane_rsp_valid(lane.rsp_valid),
      .lane_rsp(lane.rsp),
      .snoop_req_valid(snoop_req_valid),
      .snoop_req(snoop_req),
      .snoop_req_take(snoop_req_take),
      .stat_hit(stat_hit),
      .stat_miss(stat_miss),
      .stat_tenant(stat_tenant),
      .probe_done_now(probe_done_now),
      .probe_done_ack(probe_done_ack),
      .fault_valid(pipe_fault_valid),
      .fault(pipe_fault),
      .wbb_query_valid(wbb.valid),
      .wbb_query_line(wbb.line),
      .wbb_query_busy(wbb.busy),
      .fence_valid(flip.fence_valid),
      .fence_page(flip.fence_page),
      .flip_wake(flip.wake),
      .flip_wake_failed(flip.wake_failed),
      .flip_wake_to_device(flip.wake_to_device),
      .flip_req_valid(flip.req_valid),
      .flip_req_ready(flip.req_ready),
      .flip_req_page(flip.req_page),
      .flip_req_tenant(flip.req_tenant),
      .tenant_hold(hold.hold),
      .probe_only(hold.probe_only)
  );

  // GoAck and snoop results, never refused
  akm_fifo #(
      .WIDTH(LINE_ADDR_W),
      .DEPTH(GOACK_DEPTH)
  ) u_goack_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(host.goack_valid),
      .push_ready(goack_queue_ready),
      .push_data(host.goack_line),
      .pop_valid(goack_valid),
      .pop_ready(goack_take),
      .pop_data(goack_line),
      .count(goack_queue_count)
  );

  akm_fifo #(
      .WIDTH($bits(akm_snoop_done_t)),
      .DEPTH(SNOOPS_MAX)
  ) u_snoop_done_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(host.snoop_done_valid),
      .push_ready(snoop_done_queue_ready),
      .push_data(host.snoop_done),
      .pop_valid(snoop_done_valid),
      .pop_ready(snoop_done_take),
      .pop_data(snoop_done),
      .count(snoop_done_queue_count)
  );

  // Grants out; the pipeline only starts a host op with a slot free here
  akm_fifo #(
      .WIDTH($bits(akm_host_grant_t)),
      .DEPTH(GRANT_DEPTH)
  ) u_grant_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(grant_push),
      .push_ready(grant_queue_ready),
      .push_data(grant),
      .pop_valid(host.grant_valid),
      .pop_ready(host.grant_ready),
      .pop_data(host.grant),
      .count(grant_count)
  );

  // Snoops out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host.snoop_valid <= 1'b0;
      host.snoop <= '0;
    end else if (snoop_req_take) begin
      host.snoop_valid <= 1'b1;
      host.snoop <= snoop_req;
    end else if (host.snoop_ready) begin
      host.snoop_valid <= 1'b0;
    end
  end

  assign snoop_req_take = snoop_req_valid && (!host.snoop_valid || host.snoop_ready);

  // Device answers
  always_comb begin
    dev_rsp.rd_valid = rd_valid;
    dev_rsp.wr_valid = wr_valid;
    for (int p = 0; p < NUM_DEV_PORTS; p++) begin
      dev_rsp.rd[p] = rd_rsp;
      dev_rsp.wr[p] = wr_rsp;
    end
  end

  // Lane requests. A write-back reads its data one cycle before it is
  // queued, and fills and write-backs take turns.
  logic [LANE_COUNT_W-1:0] lane_count;
  logic lane_push;
  akm_lane_req_t lane_push_data;
  logic wb_pending;
  logic [WBB_W-1:0] wb_pending_idx;
  logic [LINE_ADDR_W-1:0] wb_pending_line;
  logic [TENANT_W-1:0] wb_pending_tenant;
  logic lane_room;
  logic prefer_fill;
  logic fill_ready;
  logic wb_issue_ready;

  assign lane_room = (LANE_COUNT_W + 1)'(lane_count) + (LANE_COUNT_W + 1)'(wb_pending) <
      (LANE_COUNT_W + 1)'(LANE_OUT_DEPTH);
  // A candidate chosen before its tenant turned busy stays back, and the
  // search offers another in the next cycle
  assign fill_ready = fill_req_valid && !lane.busy[fill_req_tenant];
  assign wb_issue_ready = wb_issue_valid && !lane.busy[wb_issue_tenant];
  assign fill_req_take = !wb_pending && fill_ready && lane_room &&
      (prefer_fill || !wb_issue_ready);
  assign wb_issue_take = wb_issue_ready && lane_room && !fill_req_take;

  always_comb begin
    lane_push = wb_pending || fill_req_take;
    lane_push_data = '0;
    if (wb_pending) begin
      lane_push_data.write = 1'b1;
      lane_push_data.line = wb_pending_line;
      lane_push_data.tenant = wb_pending_tenant;
      lane_push_data.tag = wb_lane_tag(wb_pending_idx);
      lane_push_data.data = wbb_read_data;
    end else begin
      lane_push_data.bias_only = fill_req_bias_only;
      lane_push_data.line = fill_req_line;
      lane_push_data.tenant = fill_req_tenant;
      lane_push_data.tag = fill_lane_tag(fill_req_idx);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_pending <= 1'b0;
      wb_pending_idx <= '0;
      wb_pending_line <= '0;
      wb_pending_tenant <= '0;
      prefer_fill <= 1'b0;
    end else begin
      wb_pending <= wb_issue_take;
      wb_pending_idx <= wb_issue_idx;
      wb_pending_line <= wb_issue_line;
      wb_pending_tenant <= wb_issue_tenant;
      if (fill_req_take) begin
        prefer_fill <= 1'b0;
      end else if (wb_issue_take) begin
        prefer_fill <= 1'b1;
      end
    end
  end

  akm_fifo #(
      .WIDTH($bits(akm_lane_req_t)),
      .DEPTH(LANE_OUT_DEPTH)
  ) u_lane_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(lane_push),
      .push_ready(lane_queue_ready),
      .push_data(lane_push_data),
      .pop_valid(lane.req_valid),
      .pop_ready(lane.req_ready),
      .pop_data(lane.req),
      .count(lane_count)
  );

  // Events for control. The end of the clear goes out from its own flop, so
  // that stat.init_done rises in the first cycle req.ready may be high.
  assign stat.init_done = init_done;

  logic [MSHR_COUNT_W-1:0] probe_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.hit <= 1'b0;
      stat.miss <= 1'b0;
      stat.tenant <= '0;
      stat.probe_done <= 1'b0;
      probe_pending <= '0;
    end else begin
      stat.hit <= stat_hit;
      stat.miss <= stat_miss;
      stat.tenant <= stat_tenant;
      stat.probe_done <= probe_pending != '0;
      probe_pending <= probe_pending + MSHR_COUNT_W'(probe_done_now) +
          MSHR_COUNT_W'(probe_done_ack) - MSHR_COUNT_W'(probe_pending != '0);
    end
  end

  // Faults. The pipeline decides one op per cycle, so it raises at most one
  // fault per cycle, WB_ERR included, and they never queue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault.valid <= 1'b0;
      fault.fault <= '0;
    end else begin
      fault.valid <= pipe_fault_valid;
      fault.fault <= pipe_fault;
    end
  end

endmodule
