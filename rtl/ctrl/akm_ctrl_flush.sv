// Probe engine for range flushes and the page drains of bias flips.
// START latches the range and measures it in two cycles. A range of at most
// one cache's worth of lines is walked line by line, otherwise every (way, set)
// of every bank gets a way probe. A drain is a line walk over the 64 lines of
// one page with flip probes. Each bank has its own walker and probe register,
// so a stalled bank never holds up the others, and a run ends once every probe
// it issued has reported probe_done. Flushes and drains run one at a time in
// the order they were asked for.
module akm_ctrl_flush
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   start,
    input logic                   invalidate,
    input logic [LINE_ADDR_W-1:0] first_line,
    input logic [LINE_ADDR_W-1:0] last_line,

    output logic                   busy,
    output logic                   done,
    output logic [LINE_ADDR_W-1:0] range_lo,
    output logic [LINE_ADDR_W-1:0] range_hi,

    input  logic              drain_valid,
    output logic              drain_ready,
    input  logic [PAGE_W-1:0] drain_page,
    input  logic              drain_to_device,
    output logic              drain_done,

    output logic          [NUM_BANKS-1:0] probe_valid,
    input  logic          [NUM_BANKS-1:0] probe_ready,
    output akm_line_req_t                 probe_req  [NUM_BANKS],
    input  logic          [NUM_BANKS-1:0] probe_done
);

  localparam int unsigned LINE_LIMIT_W = $clog2(NUM_BANKS * BANK_SETS * BANK_WAYS);
  localparam int unsigned HALF_W = LINE_ADDR_W / 2;
  localparam int unsigned QUAD_W = LINE_ADDR_W - BANK_W;
  localparam int unsigned STEP_W = QUAD_W / 2;
  localparam int unsigned WAY_STEPS = BANK_SETS * BANK_WAYS;
  localparam int unsigned OUTSTANDING_W = 16;

  typedef enum logic [1:0] {
    FLUSH_IDLE,
    FLUSH_MEASURE_LOW,
    FLUSH_MEASURE_HIGH,
    FLUSH_RUN
  } flush_state_e;

  flush_state_e state;
  logic flush_pending;
  logic flush_behind_drain;
  logic flush_first;
  logic start_now;
  logic draining;
  logic to_device_q;
  logic [LINE_ADDR_W-1:0] walk_lo;
  logic [LINE_ADDR_W-1:0] walk_hi;
  logic invalidate_q;
  logic way_walk;
  logic [HALF_W:0] low_difference;
  logic [HALF_W:0] high_difference;
  logic [QUAD_W-STEP_W-1:0] upper_base;
  logic [QUAD_W-STEP_W-1:0] upper_next;
  logic [QUAD_W-1:0] last_quad;
  logic [NUM_BANKS-1:0] walking;
  logic [NUM_BANKS-1:0][OUTSTANDING_W-1:0] outstanding;
  logic launch;
  logic finished;
  logic small_range;
  logic empty_range;

  // A START that finds a drain running, or one being taken, waits in
  // flush_pending. It goes ahead of a drain that is asked for later, but
  // behind one that was already waiting when the START came.
  assign busy = flush_pending || ((state != FLUSH_IDLE) && !draining);
  assign flush_first = flush_pending && !(flush_behind_drain && drain_valid);
  assign drain_ready = (state == FLUSH_IDLE) && !flush_first;
  assign start_now = start && !busy && (state == FLUSH_IDLE) && !drain_valid;
  assign last_quad = walk_hi[LINE_ADDR_W-1:BANK_W];

  // Range size: hi - lo in two 16-bit halves
  assign empty_range = high_difference[HALF_W];
  assign small_range = ({high_difference[HALF_W-1:0], low_difference[HALF_W-1:0]}
      >> LINE_LIMIT_W) == '0;

  always_comb begin
    finished = (walking == '0) && (probe_valid == '0);
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      finished = finished && (outstanding[b] == '0);
    end
  end

  // Flush range, latched by every START that is not ignored
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_pending <= 1'b0;
      flush_behind_drain <= 1'b0;
      invalidate_q <= 1'b0;
      range_lo <= '0;
      range_hi <= '0;
    end else begin
      if (start && !busy) begin
        invalidate_q <= invalidate;
        range_lo <= first_line;
        range_hi <= last_line;
      end
      if (start && !busy && !start_now) begin
        flush_pending <= 1'b1;
        flush_behind_drain <= drain_valid && !drain_ready;
      end else if ((state == FLUSH_IDLE) && flush_first) begin
        flush_pending <= 1'b0;
        flush_behind_drain <= 1'b0;
      end else if ((state == FLUSH_IDLE) && drain_valid) begin
        flush_behind_drain <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FLUSH_IDLE;
      done <= 1'b0;
      drain_done <= 1'b0;
      launch <= 1'b0;
      draining <= 1'b0;
      to_device_q <= 1'b0;
      walk_lo <= '0;
      walk_hi <= '0;
      low_difference <= '0;
      high_difference <= '0;
      upper_next <= '0;
    end else begin
      done <= 1'b0;
      drain_done <= 1'b0;
      launch <= 1'b0;
      case (state)
        FLUSH_IDLE: begin
          if (flush_first) begin
            state <= FLUSH_MEASURE_LOW;
            draining <= 1'b0;
            walk_lo <= range_lo;
            walk_hi <= range_hi;
          end else if (drain_valid) begin
            state <= FLUSH_MEASURE_LOW;
            draining <= 1'b1;
            to_device_q <= drain_to_device;
            walk_lo <= {drain_page, LINE_IN_PAGE_W'(0)};
            walk_hi <= {drain_page, {LINE_IN_PAGE_W{1'b1}}};
          end else if (start_now) begin
            state <= FLUSH_MEASURE_LOW;
            draining <= 1'b0;
            walk_lo <= first_line;
            walk_hi <= last_line;
          end
        end
        FLUSH_MEASURE_LOW: begin
          state <= FLUSH_MEASURE_HIGH;
          low_difference <= {1'b0, walk_hi[HALF_W-1:0]} - {1'b0, walk_lo[HALF_W-1:0]};
          upper_next <= upper_base + 1'b1;
        end
        FLUSH_MEASURE_HIGH: begin
          state <= FLUSH_RUN;
          high_difference <= {1'b0, walk_hi[LINE_ADDR_W-1:HALF_W]}
              - {1'b0, walk_lo[LINE_ADDR_W-1:HALF_W]} - (HALF_W + 1)'(low_difference[HALF_W]);
          launch <= 1'b1;
        end
        default: begin
          if (!launch && finished) begin
            state <= FLUSH_IDLE;
            done <= !draining;
            drain_done <= draining;
          end
        end
      endcase
    end
  end

  assign upper_base = walk_lo[LINE_ADDR_W-1:BANK_W+STEP_W];

  // Walk mode, chosen in the first cycle of the run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      way_walk <= 1'b0;
    end else if (launch) begin
      way_walk <= !small_range;
    end
  end

  // Per-bank walkers
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [STEP_W-1:0] step;
    logic wrapped;
    logic first_step;
    logic [QUAD_W-1:0] quad;
    logic [LINE_ADDR_W-1:0] line;
    logic below_range;
    logic above_range;
    logic last_step;
    logic advance;
    logic issue;
    akm_line_req_t next_req;

    // Line walk: the one line of each aligned group of four that maps here
    assign quad = {wrapped ? upper_next : upper_base, step};
    assign line = {quad, BANK_W'(b) ^ quad[5:4] ^ quad[11:10]};
    assign below_range = first_step && (line[BANK_W-1:0] < walk_lo[BANK_W-1:0]);
    assign above_range = (quad == last_quad) && (line[BANK_W-1:0] > walk_hi[BANK_W-1:0]);
    assign last_step = way_walk ? (step == STEP_W'(WAY_STEPS - 1)) : (quad == last_quad);
    assign advance = walking[b] && (!probe_valid[b] || probe_ready[b]);
    assign issue = advance && (way_walk || (!below_range && !above_range));

    always_comb begin
      next_req = '0;
      next_req.src = SRC_PROBE;
      next_req.tenant = '0;
      if (draining) begin
        next_req.op   = to_device_q ? OP_PRB_FLIP_DEV : OP_PRB_FLIP_HOST;
        next_req.line = line;
      end else if (way_walk) begin
        next_req.op   = invalidate_q ? OP_PRB_INV_WAY : OP_PRB_FLUSH_WAY;
        next_req.line = LINE_ADDR_W'(step);
      end else begin
        next_req.op   = invalidate_q ? OP_PRB_INV_LINE : OP_PRB_FLUSH_LINE;
        next_req.line = line;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        walking[b] <= 1'b0;
        step <= '0;
        wrapped <= 1'b0;
        first_step <= 1'b0;
        probe_valid[b] <= 1'b0;
      end else begin
        if (launch && !empty_range) begin
          walking[b] <= 1'b1;
          step <= small_range ? walk_lo[BANK_W+STEP_W-1:BANK_W] : '0;
          wrapped <= 1'b0;
          first_step <= 1'b1;
        end else if (advance) begin
          walking[b] <= !last_step;
          step <= step + 1'b1;
          wrapped <= wrapped || (step == '1);
          first_step <= 1'b0;
        end

        if (issue) begin
          probe_valid[b] <= 1'b1;
        end else if (probe_ready[b]) begin
          probe_valid[b] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (issue) begin
        probe_req[b] <= next_req;
      end
    end

    // Probes issued and not yet done
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding[b] <= '0;
      end else if (probe_valid[b] && probe_ready[b] && !probe_done[b]) begin
        outstanding[b] <= outstanding[b] + 1'b1;
      end else if (probe_done[b] && !(probe_valid[b] && probe_ready[b])
                   && outstanding[b] != '0) begin
        outstanding[b] <= outstanding[b] - 1'b1;
      end
    end
  end

endmodule
