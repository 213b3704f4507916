// Checker bound to akm_ctrl_flush: probes stay inside the walk they belong to.
module akm_ctrl_flush_chk
  import akm_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  start,
    input logic                                  busy,
    input logic                                  done,
    input logic                                  way_walk,
    input logic                                  invalidate_q,
    input logic          [LINE_ADDR_W-1:0]       range_lo,
    input logic          [LINE_ADDR_W-1:0]       range_hi,
    input logic          [  NUM_BANKS-1:0]       walking,
    input logic          [  NUM_BANKS-1:0]       probe_valid,
    input logic          [  NUM_BANKS-1:0]       probe_ready,
    input akm_line_req_t                         probe_req   [NUM_BANKS],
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

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    probe_only_when_busy :
    assert property (@(posedge clk) disable iff (!rst_n) probe_valid[b] |-> busy)
    else $error("%m: probe outside a flush");

    probe_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        probe_valid[b] |-> probe_req[b].src == SRC_PROBE && probe_req[b].tenant == '0)
    else $error("%m: probe with wrong source or tenant");

    line_probe_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        probe_valid[b] && !way_walk |-> probe_req[b].line >= range_lo
        && probe_req[b].line <= range_hi && bank_of(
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
    .way_walk(way_walk),
    .invalidate_q(invalidate_q),
    .range_lo(range_lo),
    .range_hi(range_hi),
    .walking(walking),
    .probe_valid(probe_valid),
    .probe_ready(probe_ready),
    .probe_req(probe_req),
    .probe_done(probe_done),
    .outstanding(outstanding)
);
