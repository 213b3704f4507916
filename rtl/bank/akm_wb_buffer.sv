// Write-back buffer: 32 full-line writes on their way to memory, at most one
// per line, each kept until the lane returns its B. The pipeline compares
// lines in S2 and claims an entry in S3 (hold set), and the data lands two
// stages later, or the entry waits for snoop data. Read misses of a buffered
// line are filled from here (pin). A B with an error keeps its entry valid,
// still serving fills, until the pipeline has scrubbed the line, and a dirty
// host answer to the scrub goes back into the entry as a new write.
module akm_wb_buffer
  import akm_pkg::*;
  import akm_bank_pkg::*;
#(
    parameter int unsigned LOOKUPS = 3
) (
    input logic clk,
    input logic rst_n,

    input  logic [LINE_ADDR_W-1:0] lookup_line[LOOKUPS],
    output logic                   lookup_hit [LOOKUPS],
    output logic [      WBB_W-1:0] lookup_idx [LOOKUPS],
    output logic                   free_any,
    output logic [      WBB_W-1:0] free_idx,
    output logic                   free_shared,

    output logic [WBB_ENTRIES-1:0] valid,
    output logic [WBB_ENTRIES-1:0] writable,
    output logic [WBB_ENTRIES-1:0] has_data,
    output logic [WBB_ENTRIES-1:0] hold,
    output logic [WBB_ENTRIES-1:0] acked,
    output logic [WBB_ENTRIES-1:0] fault_wait,

    input akm_wbb_claim_t claim,

    input logic             pin_valid,
    input logic [WBB_W-1:0] pin_idx,
    input logic             unpin_valid,
    input logic [WBB_W-1:0] unpin_idx,
    input logic             release_valid,
    input logic [WBB_W-1:0] release_idx,

    input logic              write_valid,
    input logic [ WBB_W-1:0] write_idx,
    input logic [DATA_W-1:0] write_data,

    input  logic              pipe_read_valid,
    input  logic [ WBB_W-1:0] pipe_read_idx,
    output logic [DATA_W-1:0] read_data,

    output logic                   issue_valid,
    output logic [      WBB_W-1:0] issue_idx,
    output logic [LINE_ADDR_W-1:0] issue_line,
    output logic [   TENANT_W-1:0] issue_tenant,
    input  logic                   issue_take,
    input  logic [NUM_TENANTS-1:0] lane_busy,

    input  logic             ack_valid,
    input  logic [WBB_W-1:0] ack_idx,
    input  logic             ack_err,
    output logic             probe_ack,
    output logic             free_event,

    output logic                   scrub_valid,
    output logic [LINE_ADDR_W-1:0] scrub_line,
    output logic [   TENANT_W-1:0] scrub_tenant,
    input  logic                   scrub_take,
    input  logic                   scrub_back_valid,
    input  logic [      WBB_W-1:0] scrub_back_idx,
    input  logic                   scrub_end_valid,
    input  logic [      WBB_W-1:0] scrub_end_idx,
    input  logic                   scrub_end_rewrite,
    input  logic                   resource_event,

    input  logic                   query_valid,
    input  logic [LINE_ADDR_W-1:0] query_line,
    output logic                   query_busy
);

  logic [LINE_ADDR_W-1:0] line[WBB_ENTRIES];
  logic [TENANT_W-1:0] tenant[WBB_ENTRIES];
  logic [WBB_ENTRIES-1:0] issued;
  logic [WBB_ENTRIES-1:0] probe_wait;
  logic [WBB_ENTRIES-1:0] pinned;
  logic [WBB_ENTRIES-1:0] scrub_busy;
  logic [WBB_ENTRIES-1:0] scrub_blocked;
  logic [WBB_ENTRIES-1:0] scrub_ready;
  logic [WBB_ENTRIES-1:0] issuable;
  logic [WBB_ENTRIES-1:0] issue_busy;
  logic [WBB_W-1:0] issue_pointer;
  logic issue_candidate_valid;
  logic [WBB_W-1:0] issue_candidate_idx;
  logic issue_next_valid;
  logic [WBB_W-1:0] issue_next_idx;
  logic [WBB_W-1:0] fault_pointer;
  logic [WBB_W-1:0] fault_idx;
  logic [WBB_ENTRIES-1:0] acked_next;
  logic [WBB_ENTRIES-1:0] pinned_next;
  logic [WBB_ENTRIES-1:0] fault_wait_next;
  logic [WBB_ENTRIES-1:0] retire;
  logic release_frees;

  // Line compares
  always_comb begin
    for (int l = 0; l < LOOKUPS; l++) begin
      lookup_hit[l] = 1'b0;
      lookup_idx[l] = '0;
      for (int i = 0; i < WBB_ENTRIES; i++) begin
        if (valid[i] && line[i] == lookup_line[l]) begin
          lookup_hit[l] = 1'b1;
          lookup_idx[l] = WBB_W'(i);
        end
      end
    end
  end

  // A fresh write can go into an entry that has not left yet
  assign writable = ~issued & ~hold & ~pinned & ~probe_wait;

  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int i = WBB_ENTRIES - 1; i >= 0; i--) begin
      if (!valid[i]) begin
        free_any = 1'b1;
        free_idx = WBB_W'(i);
      end
    end
  end

  // The last free entry is kept for the dirty victim of a fill whose own line
  // is buffered and has its B. Taking it frees that fill's tracker and pin,
  // so the entry of its line retires at once or is scrubbed next. Without the
  // spare, 32 entries pinned by fills that each wait for a victim entry would
  // never drain.
  logic [WBB_ENTRIES-1:0] free_entries;

  assign free_entries = ~valid;
  assign free_shared  = (free_entries & (free_entries - 1'b1)) != '0;

  // An entry retires once its B is in, no fill has it pinned and a failed
  // write has been scrubbed. A pin in the cycle of the B keeps the entry, and
  // a scrub that rewrites the entry waits for the B of the new write.
  always_comb begin
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      acked_next[i] = (acked[i] && !(scrub_end_valid && scrub_end_rewrite &&
                                     scrub_end_idx == WBB_W'(i))) ||
          (ack_valid && ack_idx == WBB_W'(i));
      pinned_next[i] = (pinned[i] && !(unpin_valid && unpin_idx == WBB_W'(i))) ||
          (pin_valid && pin_idx == WBB_W'(i));
      fault_wait_next[i] = (fault_wait[i] && !(scrub_end_valid && scrub_end_idx == WBB_W'(i))) ||
          (ack_valid && ack_err && ack_idx == WBB_W'(i));
      retire[i] = valid[i] && acked_next[i] && !pinned_next[i] && !fault_wait_next[i];
    end
  end

  assign release_frees = release_valid && !has_data[release_idx];

  // A B that leaves its entry in place still wakes a fill that waits for the
  // kept entry, since only a fill whose own entry has its B may take it
  assign free_event = (retire != '0) || release_frees || write_valid || ack_valid;
  assign probe_ack = ack_valid && probe_wait[ack_idx];

  // Entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      has_data <= '0;
      hold <= '0;
      issued <= '0;
      pinned <= '0;
      acked <= '0;
      fault_wait <= '0;
      probe_wait <= '0;
      scrub_busy <= '0;
      scrub_blocked <= '0;
    end else begin
      valid <= valid & ~retire;
      acked <= acked_next;
      pinned <= pinned_next;
      fault_wait <= fault_wait_next;
      if (issue_valid && issue_take) begin
        issued[issue_idx] <= 1'b1;
      end
      if (resource_event) begin
        scrub_blocked <= '0;
      end
      if (scrub_valid && scrub_take) begin
        scrub_busy[fault_idx] <= 1'b1;
      end
      if (scrub_back_valid) begin
        scrub_busy[scrub_back_idx] <= 1'b0;
        scrub_blocked[scrub_back_idx] <= !resource_event;
      end
      if (scrub_end_valid) begin
        scrub_busy[scrub_end_idx] <= 1'b0;
        if (scrub_end_rewrite) begin
          issued[scrub_end_idx] <= 1'b0;
        end
      end
      if (ack_valid) begin
        probe_wait[ack_idx] <= 1'b0;
      end
      if (release_valid) begin
        hold[release_idx] <= 1'b0;
        if (!has_data[release_idx]) begin
          valid[release_idx] <= 1'b0;
        end
      end
      if (write_valid) begin
        has_data[write_idx] <= 1'b1;
        hold[write_idx] <= 1'b0;
      end
      if (claim.valid) begin
        hold[claim.idx] <= 1'b1;
        if (claim.probe) begin
          probe_wait[claim.idx] <= 1'b1;
        end
        if (claim.allocate) begin
          valid[claim.idx] <= 1'b1;
          has_data[claim.idx] <= 1'b0;
          issued[claim.idx] <= 1'b0;
          pinned[claim.idx] <= 1'b0;
          acked[claim.idx] <= 1'b0;
          fault_wait[claim.idx] <= 1'b0;
          scrub_busy[claim.idx] <= 1'b0;
          scrub_blocked[claim.idx] <= 1'b0;
        end
      end
    end
  end

  // A newer write to the line brings its own tenant
  always_ff @(posedge clk) begin
    if (claim.valid) begin
      tenant[claim.idx] <= claim.tenant;
      if (claim.allocate) begin
        line[claim.idx] <= claim.line;
      end
    end
  end

  // Issue to the lane. An entry claimed in this very cycle stays back, since
  // its data is about to be replaced. The entry to issue is chosen a cycle
  // ahead from the flops, skipping the one offered now, and checked again
  // against this cycle's claim, so the claim only meets a five-bit compare.
  always_comb begin
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      issuable[i] = valid[i] && has_data[i] && !hold[i] && !issued[i];
    end
  end

  // Entries of tenants that the lane reports busy are not chosen
  always_comb begin
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      issue_busy[i] = lane_busy[tenant[i]];
    end
  end

  always_comb begin
    logic [WBB_ENTRIES-1:0] search;
    logic upper_found;
    logic [WBB_W-1:0] upper_idx;
    search = issuable & ~issue_busy;
    if (issue_candidate_valid) begin
      search[issue_candidate_idx] = 1'b0;
    end
    upper_found = 1'b0;
    upper_idx = '0;
    issue_next_valid = 1'b0;
    issue_next_idx = '0;
    for (int i = WBB_ENTRIES - 1; i >= 0; i--) begin
      if (search[i]) begin
        issue_next_valid = 1'b1;
        issue_next_idx   = WBB_W'(i);
        if (WBB_W'(i) >= issue_pointer) begin
          upper_found = 1'b1;
          upper_idx   = WBB_W'(i);
        end
      end
    end
    if (upper_found) begin
      issue_next_idx = upper_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_candidate_valid <= 1'b0;
      issue_candidate_idx   <= '0;
    end else begin
      issue_candidate_valid <= issue_next_valid;
      issue_candidate_idx   <= issue_next_idx;
    end
  end

  assign issue_idx = issue_candidate_idx;
  assign issue_valid = issue_candidate_valid && issuable[issue_idx] &&
      !(claim.valid && claim.idx == issue_idx) && !pipe_read_valid;

  assign issue_line = line[issue_idx];
  assign issue_tenant = tenant[issue_idx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_pointer <= '0;
    end else if (issue_valid && issue_take) begin
      issue_pointer <= issue_idx + 1'b1;
    end
  end

  // Failed writes waiting for their scrub, round-robin by index. A scrub that
  // had to wait is offered again after a tracker or buffer entry is freed.
  assign scrub_ready = fault_wait & ~scrub_busy & ~scrub_blocked;

  always_comb begin
    logic upper_found;
    logic lower_found;
    logic [WBB_W-1:0] upper_idx;
    logic [WBB_W-1:0] lower_idx;
    upper_found = 1'b0;
    lower_found = 1'b0;
    upper_idx   = '0;
    lower_idx   = '0;
    for (int i = WBB_ENTRIES - 1; i >= 0; i--) begin
      if (scrub_ready[i]) begin
        lower_found = 1'b1;
        lower_idx   = WBB_W'(i);
        if (WBB_W'(i) >= fault_pointer) begin
          upper_found = 1'b1;
          upper_idx   = WBB_W'(i);
        end
      end
    end
    scrub_valid = lower_found;
    fault_idx   = upper_found ? upper_idx : lower_idx;
  end

  assign scrub_line   = line[fault_idx];
  assign scrub_tenant = tenant[fault_idx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_pointer <= '0;
    end else if (scrub_valid && scrub_take) begin
      fault_pointer <= fault_idx + 1'b1;
    end
  end

  // Migration engine query. We keep the query cycle's valid entries and compare
  // their lines a cycle later, which is exact because a line is only written
  // when a free entry is allocated.
  logic [WBB_ENTRIES-1:0] query_held;
  logic [LINE_ADDR_W-1:0] query_line_q;
  logic [WBB_ENTRIES-1:0] query_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_held <= '0;
    end else begin
      query_held <= query_valid ? valid : '0;
    end
  end

  always_ff @(posedge clk) begin
    query_line_q <= query_line;
  end

  always_comb begin
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      query_match[i] = query_held[i] && line[i] == query_line_q;
    end
  end

  assign query_busy = query_match != '0;

  // Data, read by the pipeline or for an issue
  akm_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(WBB_ENTRIES)
  ) u_data (
      .clk(clk),
      .we(write_valid),
      .waddr(write_idx),
      .wdata(write_data),
      .re(pipe_read_valid || (issue_valid && issue_take)),
      .raddr(pipe_read_valid ? pipe_read_idx : issue_idx),
      .rdata(read_data)
  );

endmodule
