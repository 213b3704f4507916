// Checker bound to akm_ctrl_flush: probes stay inside the walk they belong to.
module akm_ctrl_flush_chk
  import akm_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  start,
    input logic                                  busy,
    input logic                                  done,
    input logic                                  state_idle,
    input logic                                  way_walk,
    input logic                                  invalidate_q,
    input logic          [LINE_ADDR_W-1:0]       range_lo,
    input logic          [LINE_ADDR_W-1:0]       range_hi,
    input logic                                  draining,
    input logic          [LINE_ADDR_W-1:0]       walk_lo,
    input logic          [LINE_ADDR_W-1:0]       walk_hi,
    input logic                                  drain_valid,
    input logic                                  drain_ready,
    input logic          [     PAGE_W-1:0]       drain_page,
    input logic                                  drain_to_device,
    input logic                                  drain_done,
    input logic          [  NUM_BANKS-1:0]       walking,
    input logic          [  NUM_BANKS-1:0]       probe_valid,
    input logic          [  NUM_BANKS-1:0]       probe_ready,
    input akm_line_req_t                         probe_req      [NUM_BANKS],
    input logic          [  NUM_BANKS-1:0]       probe_done,
    input logic          [  NUM_BANKS-1:0][15:0] outstanding
);

  localparam int unsigned WAY_STEPS = BANK_SETS * BANK_WAYS;

  // State of the previous cycle
  logic busy_start_q;
  logic done_q;
  logic [LINE_ADDR_W-1:0] range_lo_q;
  logic [LINE_ADDR_W-1:0] range_hi_q;
  logic [NUM_BANKS-1:0][15:0] outstanding_q;
  logic [NUM_BANKS-1:0] walking_q;

  always_ff @(posedge clk) begin
    busy_start_q <= busy && start;
    done_q <= done;
    range_lo_q <= range_lo;
    range_hi_q <= range_hi;
    outstanding_q <= outstanding;
    walking_q <= walking;
  end

  start_ignored_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_start_q |-> range_lo == range_lo_q && range_hi == range_hi_q)
  else $error("%m: START while busy changed the range");

  done_only_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !done_q |-> outstanding_q == '0 && walking_q == '0)
  else $error("%m: done with probes in flight");

  drain_done_only_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_done |-> outstanding_q == '0 && walking_q == '0)
  else $error("%m: drain done with probes in flight");

  // Drains: the page asked for is held until taken, and each drain that is
  // taken ends with exactly one drain_done after probes of all 64 lines
  logic drain_open;
  logic [PAGE_W-1:0] open_page;
  logic open_to_device;
  logic [LINES_PER_PAGE-1:0] lines_seen;
  logic [NUM_BANKS-1:0][LINES_PER_PAGE-1:0] handed;
  logic [LINES_PER_PAGE-1:0] handed_all;
  logic [NUM_BANKS-1:0] repeated;
  logic flip_kind_open;
  logic [NUM_BANKS-1:0] probe_fire;
  logic [NUM_BANKS-1:0] probe_is_flip;
  logic any_outstanding;

  always_comb begin
    handed_all = '0;
    any_outstanding = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      probe_fire[b] = probe_valid[b] && probe_ready[b];
      probe_is_flip[b] = (probe_req[b].op == OP_PRB_FLIP_DEV)
          || (probe_req[b].op == OP_PRB_FLIP_HOST);
      handed[b] = '0;
      if (probe_fire[b] && probe_is_flip[b]) begin
        handed[b][probe_req[b].line[LINE_IN_PAGE_W-1:0]] = 1'b1;
      end
      repeated[b] = (handed[b] & (lines_seen | handed_all)) != '0;
      handed_all = handed_all | handed[b];
      any_outstanding = any_outstanding || (outstanding[b] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_open <= 1'b0;
      lines_seen <= '0;
      flip_kind_open <= 1'b0;
    end else begin
      if (drain_valid && drain_ready) begin
        drain_open <= 1'b1;
        open_page <= drain_page;
        open_to_device <= drain_to_device;
        lines_seen <= '0;
      end else begin
        lines_seen <= lines_seen | handed_all;
        if (drain_done) begin
          drain_open <= 1'b0;
        end
      end
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (probe_fire[b]) begin
          flip_kind_open <= probe_is_flip[b];
        end
      end
    end
  end

  drain_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && !drain_ready |=> drain_valid && $stable(
      drain_page
  ) && $stable(
      drain_to_device
  ))
  else $error("%m: drain request dropped or changed before it was taken");

  drain_taken_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && drain_ready |-> !drain_open || drain_done)
  else $error("%m: drain taken while another is open");

  drain_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> drain_open)
  else $error("%m: drain done without a drain");

  drain_done_after_every_line :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> lines_seen == '1)
  else $error("%m: drain done before every line of the page was probed");

  flush_done_outside_drain :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !drain_open)
  else $error("%m: flush done while a drain is open");

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    probe_only_when_running :
    assert property (@(posedge clk) disable iff (!rst_n) probe_valid[b] |-> !state_idle)
    else $error("%m: probe outside a flush or drain");

    drain_probe_of_page :
    assert property (@(posedge clk) disable iff (!rst_n)
        probe_valid[b] && probe_is_flip[b] |-> drain_open
        && probe_req[b].line[LINE_ADDR_W-1:LINE_IN_PAGE_W] == open_page
        && probe_req[b].op == (open_to_device ? OP_PRB_FLIP_DEV : OP_PRB_FLIP_HOST)
        && bank_of(
        probe_req[b].line
    ) == BANK_W'(b))
    else $error("%m: flip probe %h not of the open drain", probe_req[b].line);

    drain_probe_once :
    assert property (@(posedge clk) disable iff (!rst_n) !repeated[b])
    else $error("%m: line %h of a drain probed twice", probe_req[b].line);

    no_probe_outside_drain_while_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        probe_valid[b] && drain_open |-> probe_is_flip[b])
    else $error("%m: flush probe during a drain");

    // A flush probe and a flip probe are never outstanding together
    one_kind_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
        probe_fire[b] && any_outstanding |-> probe_is_flip[b] == flip_kind_open)
    else $error("%m: flush and drain probes outstanding at once");

    probe_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        probe_valid[b] |-> probe_req[b].src == SRC_PROBE && probe_req[b].tenant == '0)
    else $error("%m: probe with wrong source or tenant");

    line_probe_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        probe_valid[b] && !way_walk && !draining |-> probe_req[b].line >= walk_lo
        && probe_req[b].line <= walk_hi && bank_of(
        probe_req[b].line
    ) == BANK_W'(b) && probe_req[b].op == (invalidate_q ? OP_PRB_INV_LINE : OP_PRB_FLUSH_LINE))
    else $error("%m: line probe %h outside the range or bank", probe_req[b].line);

    way_probe_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
        probe_valid[b] && way_walk |-> probe_req[b].line < LINE_ADDR_W'(WAY_STEPS)
        && probe_req[b].op == (invalidate_q ? OP_PRB_INV_WAY : OP_PRB_FLUSH_WAY))
    else $error("%m: way probe %h malformed", probe_req[b].line);

    done_matches_probe :
    assert property (@(posedge clk) disable iff (!rst_n)
        probe_done[b] |-> outstanding[b] != '0 || (probe_valid[b] && probe_ready[b]))
    else $error("%m: probe_done from bank %0d with no probe outstanding", b);
  end

endmodule

bind akm_ctrl_flush akm_ctrl_flush_chk u_akm_ctrl_flush_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .busy(busy),
    .done(done),
    .state_idle(state == FLUSH_IDLE),
    .way_walk(way_walk),
    .invalidate_q(invalidate_q),
    .range_lo(range_lo),
    .range_hi(range_hi),
    .draining(draining),
    .walk_lo(walk_lo),
    .walk_hi(walk_hi),
    .drain_valid(drain_valid),
    .drain_ready(drain_ready),
    .drain_page(drain_page),
    .drain_to_device(drain_to_device),
    .drain_done(drain_done),
    .walking(walking),
    .probe_valid(probe_valid),
    .probe_ready(probe_ready),
    .probe_req(probe_req),
    .probe_done(probe_done),
    .outstanding(outstanding)
);
