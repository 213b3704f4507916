// One page operation of the migration engine.
// The slot walks a promotion or demotion from its remap entry read through
// the frame take, the copy and the commit, and keeps the per-line bitmaps
// that route lane accesses while the copy runs. Copy reads are offered one
// line at a time to the shared issue logic, and each takes one of the slot's
// copy buffers until its write has been handed to the memory queue.
module akm_mig_slot
  import akm_pkg::*;
  import akm_mig_pkg::*;
#(
    parameter  int unsigned LINES   = LINES_PER_PAGE,
    parameter  int unsigned BUFFERS = MIG_COPY_BUFFERS,
    parameter  int unsigned LANES   = NUM_BANKS,
    parameter  int unsigned BACKOFF = 32,
    localparam int unsigned LINE_W  = $clog2(LINES),
    localparam int unsigned BUF_W   = $clog2(BUFFERS)
) (
    input logic clk,
    input logic rst_n,

    input  logic                            alloc,
    input  logic                            alloc_demote,
    input  logic             [  PAGE_W-1:0] alloc_page,
    input  logic             [TENANT_W-1:0] alloc_tenant,
    input  logic             [ FRAME_W-1:0] alloc_frame,
    input  logic                            duplicate,
    output akm_mig_state_e                  state,
    output logic                            demote,
    output logic             [  PAGE_W-1:0] page,
    output logic             [TENANT_W-1:0] tenant,
    output logic             [ FRAME_W-1:0] frame,
    output logic                            visible,
    output akm_remap_entry_t                dest,

    output logic             table_req,
    input  logic             table_grant,
    input  logic             table_rsp_valid,
    input  logic             table_rsp_err,
    input  akm_remap_entry_t table_rsp_entry,

    output logic               take_req,
    input  logic               take_grant,
    input  logic               take_refused,
    input  logic               take_done,
    input  logic               take_err,
    input  logic [FRAME_W-1:0] take_frame,

    output logic              issue_req,
    output logic [LINE_W-1:0] issue_line,
    output logic [ BUF_W-1:0] issue_buffer,
    input  logic              issue_grant,
    output logic              issue_raced,
    input  logic              query_done,
    input  logic              query_busy,
    input  logic [LINE_W-1:0] query_line,
    input  logic [ BUF_W-1:0] query_buffer,
    input  logic              read_rsp_valid,
    input  logic [ BUF_W-1:0] read_rsp_buffer,
    input  logic              read_rsp_err,

    output logic              write_req,
    output logic [ BUF_W-1:0] write_buffer,
    output logic [LINE_W-1:0] write_line,
    input  logic              write_grant,
    input  logic              write_rsp_valid,
    input  logic [LINE_W-1:0] write_rsp_line,
    input  logic              write_rsp_err,

    input  logic [LANES-1:0]             lane_write_seen,
    input  logic [LANES-1:0]             lane_write_proceed,
    input  logic [LANES-1:0]             lane_write_park,
    input  logic [LANES-1:0][LINE_W-1:0] lane_line,
    input  logic [LANES-1:0]             wdone_valid,
    input  logic [LANES-1:0][LINE_W-1:0] wdone_line,
    output logic [LINES-1:0]             copied,
    output logic [LINES-1:0]             copy_busy,

    output logic commit_req,
    input  logic commit_grant,
    input  logic commit_done,
    input  logic commit_err,
    output logic shoot_req,
    input  logic shoot_grant,

    output logic          drop_req,
    output akm_mig_drop_t drop,
    input  logic          drop_grant,
    output logic          fault_req,
    input  logic          fault_grant,
    output logic          drain_req,
    input  logic          flip,
    input  logic          drain_done,
    output logic          free_req,
    input  logic          free_grant,
    output logic          wake_event
);

  localparam int unsigned TIMER_W = $clog2(BACKOFF + 1);
  localparam logic [OUTSTANDING_W-1:0] ONE = OUTSTANDING_W'(1);

  akm_mig_state_e state_next;
  logic bias;
  // The remap entry's tenant is not needed: a promotion charges its
  // candidate's tenant and a demotion the tenant of the CLOCK hand's frame
  // verilator lint_off UNUSEDSIGNAL
  logic [2*TENANT_W-1:0] table_fields;
  // verilator lint_on UNUSEDSIGNAL
  logic has_frame;
  logic table_sent;
  logic fault_pending;
  akm_mig_drop_t drop_next;

  logic [LINES-1:0] lane_busy;
  logic [LINES-1:0] parked;
  logic [LINES-1:0] hold_wdone;
  logic [LINES-1:0] hold_timed;
  logic [TIMER_W-1:0] timer;

  logic [BUFFERS-1:0] buffer_free;
  logic [BUFFERS-1:0] buffer_ready;
  logic [BUFFERS-1:0] buffer_free_next;
  logic [BUFFERS-1:0] buffer_ready_next;
  logic [BUFFERS-1:0][LINE_W-1:0] buffer_line;
  logic [OUTSTANDING_W-1:0] outstanding;

  logic candidate_valid;
  logic [LINE_W-1:0] candidate_line;
  logic [LINES-1:0] eligible;
  logic eligible_any;
  logic [LINE_W-1:0] eligible_first;
  logic free_any;
  logic ready_any;
  logic race;

  logic [LINES-1:0] proceed_lines;
  logic [LINES-1:0] park_lines;
  logic [LINES-1:0] wdone_lines;
  logic copying;
  logic read_failed;
  logic write_failed;
  logic abort_now;
  logic commit_ready;
  logic held_back;
  logic copy_acked;
  logic drained;

  assign copying = (state == SLOT_COPY);
  assign visible = copying || (state == SLOT_COMMIT) || (state == SLOT_COMMIT_WAIT) ||
      (state == SLOT_SHOOT);

  always_comb begin
    dest = '0;
    dest.bias_dev = bias;
    if (!demote) begin
      dest.tenant = tenant;
      dest.in_hbm = 1'b1;
      dest.frame  = frame;
    end
  end

  // Lane traffic on this page
  always_comb begin
    proceed_lines = '0;
    park_lines = '0;
    wdone_lines = '0;
    race = 1'b0;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      if (lane_write_proceed[lane]) begin
        proceed_lines[lane_line[lane]] = 1'b1;
      end
      if (lane_write_park[lane]) begin
        park_lines[lane_line[lane]] = 1'b1;
      end
      if (wdone_valid[lane]) begin
        wdone_lines[wdone_line[lane]] = 1'b1;
      end
      if (lane_write_seen[lane] && (lane_line[lane] == candidate_line)) begin
        race = 1'b1;
      end
    end
  end

  // Next line to copy
  always_comb begin
    eligible = ~copied & ~copy_busy & ~lane_busy & ~hold_wdone & ~hold_timed;
    if (issue_grant) begin
      eligible[candidate_line] = 1'b0;
    end
    eligible_any   = |eligible;
    eligible_first = '0;
    for (int line = int'(LINES) - 1; line >= 0; line--) begin
      if (eligible[line]) begin
        eligible_first = LINE_W'(line);
      end
    end
  end

  always_comb begin
    free_any = |buffer_free;
    ready_any = |buffer_ready;
    issue_buffer = '0;
    write_buffer = '0;
    for (int buffer = int'(BUFFERS) - 1; buffer >= 0; buffer--) begin
      if (buffer_free[buffer]) begin
        issue_buffer = BUF_W'(buffer);
      end
      if (buffer_ready[buffer]) begin
        write_buffer = BUF_W'(buffer);
      end
    end
  end

  // A lane write looked up in the cycle of the grant is not in lane_busy
  // yet. The request is not held back for it, because that put the page
  // compare in front of the issue arbiter. The read is marked instead, and
  // the copy path drops it before the memory queue like a read that the
  // write-back buffer holds back.
  assign issue_line = candidate_line;
  assign issue_req = copying && candidate_valid && free_any && !lane_busy[candidate_line];
  assign write_req = copying && ready_any;
  assign write_line = buffer_line[write_buffer];

  assign held_back = query_done && query_busy;
  assign copy_acked = copying && write_rsp_valid && !write_rsp_err;
  assign read_failed = read_rsp_valid && read_rsp_err;
  assign write_failed = write_rsp_valid && write_rsp_err;
  assign abort_now = (copying && (read_failed || write_failed)) ||
      ((state == SLOT_COMMIT_WAIT) && commit_done && commit_err) ||
      ((state == SLOT_READ) && table_rsp_valid && table_rsp_err);
  assign commit_ready = copying && (&copied) && (lane_busy == '0) && (outstanding == '0) &&
      (&buffer_free);
  assign drained = !fault_pending && (outstanding == '0) && (&buffer_free) && (lane_busy == '0);

  assign table_req = (state == SLOT_READ) && !table_sent;
  assign table_fields = {table_rsp_entry.tenant, table_rsp_entry.reserved};
  assign take_req = (state == SLOT_TAKE);
  assign commit_req = (state == SLOT_COMMIT);
  assign shoot_req = (state == SLOT_SHOOT);
  assign drop_req = (state == SLOT_DROP);
  assign fault_req = fault_pending;
  assign drain_req = (state == SLOT_DRAIN_WAIT);
  assign free_req = (state == SLOT_FREE);

  assign wake_event = held_back || copy_acked || abort_now || (shoot_req && shoot_grant);

  // Operation steps
  always_comb begin
    state_next = state;
    drop_next  = drop;
    unique case (state)
      SLOT_IDLE: begin
        if (alloc) begin
          state_next = SLOT_CHECK;
        end
      end
      SLOT_CHECK: begin
        if (duplicate) begin
          state_next = SLOT_DROP;
          drop_next  = '{report: !demote, count: !demote, refund: 1'b1};
        end else begin
          state_next = SLOT_READ;
        end
      end
      SLOT_READ: begin
        if (table_rsp_valid) begin
          if (table_rsp_err) begin
            state_next = SLOT_ABORT;
          end else if (!demote && table_rsp_entry.in_hbm) begin
            state_next = SLOT_DROP;
            drop_next  = '{report: 1'b1, count: 1'b1, refund: 1'b1};
          end else if (!demote) begin
            state_next = SLOT_TAKE;
          end else if (table_rsp_entry.in_hbm && (table_rsp_entry.frame == frame)) begin
            state_next = SLOT_COPY;
          end else begin
            state_next = SLOT_DROP;
            drop_next  = '{report: 1'b0, count: 1'b0, refund: 1'b1};
          end
        end
      end
      SLOT_TAKE: begin
        if (take_refused) begin
          state_next = SLOT_DROP;
          drop_next  = '{report: 1'b1, count: 1'b1, refund: 1'b1};
        end else if (take_grant) begin
          state_next = SLOT_TAKE_WAIT;
        end
      end
      SLOT_TAKE_WAIT: begin
        if (take_done && take_err) begin
          state_next = SLOT_DROP;
          drop_next  = '{report: 1'b1, count: 1'b1, refund: 1'b0};
        end else if (take_done) begin
          state_next = SLOT_COPY;
        end
      end
      SLOT_COPY: begin
        if (abort_now) begin
          state_next = SLOT_ABORT;
        end else if (commit_ready) begin
          state_next = SLOT_COMMIT;
        end
      end
      SLOT_COMMIT: begin
        if (commit_grant) begin
          state_next = SLOT_COMMIT_WAIT;
        end
      end
      SLOT_COMMIT_WAIT: begin
        if (commit_done) begin
          state_next = commit_err ? SLOT_ABORT : SLOT_SHOOT;
        end
      end
      SLOT_SHOOT: begin
        if (shoot_grant) begin
          state_next = demote ? SLOT_DRAIN_WAIT : SLOT_IDLE;
        end
      end
      SLOT_DROP: begin
        if (drop_grant) begin
          state_next = SLOT_IDLE;
        end
      end
      SLOT_ABORT: begin
        if (drained) begin
          if (demote) begin
            state_next = SLOT_IDLE;
          end else if (has_frame) begin
            state_next = SLOT_DRAIN_WAIT;
          end else begin
            state_next = SLOT_DROP;
            drop_next  = '{report: 1'b1, count: 1'b0, refund: 1'b0};
          end
        end
      end
      SLOT_DRAIN_WAIT: begin
        if (flip) begin
          state_next = SLOT_DRAINING;
        end
      end
      SLOT_DRAINING: begin
        if (drain_done) begin
          state_next = SLOT_FREE;
        end
      end
      SLOT_FREE: begin
        if (free_grant) begin
          state_next = SLOT_IDLE;
        end
      end
      default: state_next = SLOT_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SLOT_IDLE;
      drop <= '0;
      demote <= 1'b0;
      page <= '0;
      tenant <= '0;
      frame <= '0;
      bias <= 1'b0;
      has_frame <= 1'b0;
      table_sent <= 1'b0;
      fault_pending <= 1'b0;
    end else begin
      state <= state_next;
      drop  <= drop_next;
      if ((state == SLOT_IDLE) && alloc) begin
        demote <= alloc_demote;
        page <= alloc_page;
        tenant <= alloc_tenant;
        frame <= alloc_frame;
        bias <= 1'b0;
        has_frame <= 1'b0;
        table_sent <= 1'b0;
      end
      if (table_req && table_grant) begin
        table_sent <= 1'b1;
      end
      if ((state == SLOT_READ) && table_rsp_valid) begin
        bias <= table_rsp_entry.bias_dev;
      end
      if ((state == SLOT_TAKE_WAIT) && take_done && !take_err) begin
        frame <= take_frame;
        has_frame <= 1'b1;
      end
      if (abort_now) begin
        fault_pending <= 1'b1;
      end else if (fault_grant) begin
        fault_pending <= 1'b0;
      end
    end
  end

  // Line bitmaps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copied <= '0;
      copy_busy <= '0;
      lane_busy <= '0;
      parked <= '0;
      hold_wdone <= '0;
      hold_timed <= '0;
      timer <= '0;
    end else if ((state == SLOT_IDLE) && alloc) begin
      copied <= '0;
      copy_busy <= '0;
      lane_busy <= '0;
      parked <= '0;
      hold_wdone <= '0;
      hold_timed <= '0;
      timer <= '0;
    end else begin
      lane_busy <= (lane_busy & ~wdone_lines) | proceed_lines;

      if (timer == TIMER_W'(1)) begin
        hold_timed <= '0;
      end
      if (timer != '0) begin
        timer <= timer - 1'b1;
      end
      hold_wdone <= hold_wdone & ~wdone_lines;

      // A write parked on a copy read that then was held back is looked up
      // again after our wake, so we wait for that write to finish instead of
      // reopening the window it could park in again.
      if (issue_req && issue_grant) begin
        copy_busy[candidate_line] <= 1'b1;
      end
      if (held_back) begin
        copy_busy[query_line] <= 1'b0;
        if (parked[query_line] || park_lines[query_line]) begin
          hold_wdone[query_line] <= 1'b1;
        end else begin
          hold_timed[query_line] <= 1'b1;
          timer <= TIMER_W'(BACKOFF);
        end
      end
      parked <= parked | park_lines;
      if (held_back) begin
        parked[query_line] <= 1'b0;
      end
      if (copy_acked) begin
        copied[write_rsp_line] <= 1'b1;
        copy_busy[write_rsp_line] <= 1'b0;
        parked[write_rsp_line] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_valid <= 1'b0;
      candidate_line  <= '0;
      issue_raced     <= 1'b0;
    end else begin
      candidate_valid <= copying && eligible_any;
      candidate_line  <= eligible_first;
      issue_raced     <= issue_req && issue_grant && race;
    end
  end

  // Copy buffers
  always_comb begin
    buffer_free_next  = buffer_free;
    buffer_ready_next = buffer_ready;
    if (issue_req && issue_grant) begin
      buffer_free_next[issue_buffer] = 1'b0;
    end
    if (held_back) begin
      buffer_free_next[query_buffer] = 1'b1;
    end
    if (read_rsp_valid) begin
      if (copying && !read_rsp_err) begin
        buffer_ready_next[read_rsp_buffer] = 1'b1;
      end else begin
        buffer_free_next[read_rsp_buffer] = 1'b1;
      end
    end
    if (write_req && write_grant) begin
      buffer_ready_next[write_buffer] = 1'b0;
      buffer_free_next[write_buffer]  = 1'b1;
    end
    if (!copying) begin
      buffer_free_next  = buffer_free_next | buffer_ready_next;
      buffer_ready_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_free  <= '1;
      buffer_ready <= '0;
      buffer_line  <= '0;
      outstanding  <= '0;
    end else begin
      buffer_free  <= buffer_free_next;
      buffer_ready <= buffer_ready_next;
      if (issue_req && issue_grant) begin
        buffer_line[issue_buffer] <= candidate_line;
      end
      outstanding <= outstanding + ((query_done && !query_busy) ? ONE : '0) +
          ((write_req && write_grant) ? ONE : '0) - (read_rsp_valid ? ONE : '0) -
          (write_rsp_valid ? ONE : '0);
    end
  end

endmodule
