// Formal harness for the copied bitmaps, lookup answers and commit of the
// migration engine: eight copy slots of four lines, four lanes, two buffers
// per slot, and the retirement ports. The copy path and the flip slot are
// modelled here. Every input is free and assumptions keep the neighbours to
// what they can send.
module akm_mig_commit_formal
  import akm_pkg::*;
  import akm_mig_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [7:0]                          alloc,
    input logic [7:0]                          alloc_demote,
    input logic [7:0][25:0]                    alloc_page,
    input logic [7:0][21:0]                    alloc_frame,
    input logic [7:0]                          table_grant,
    input logic [7:0]                          table_rsp_valid,
    input logic                                table_rsp_err,
    input akm_remap_entry_t                    table_entry,
    input logic [7:0]                          take_grant,
    input logic [7:0]                          take_refused,
    input logic [7:0]                          take_done,
    input logic                                take_err,
    input logic [21:0]                         take_frame,

    input logic [7:0] issue_grant,
    input logic       query_busy,
    input logic [7:0] read_rsp_valid,
    input logic [0:0] read_rsp_buffer,
    input logic       read_rsp_err,
    input logic [7:0] write_grant,
    input logic [7:0] write_rsp_valid,
    input logic [1:0] write_rsp_line,
    input logic       write_rsp_err,

    input logic [3:0]       lookup_valid,
    input logic [3:0][25:0] lookup_page,
    input logic [3:0][ 1:0] lookup_line,
    input logic [3:0]       lookup_write,
    input logic [3:0]       wdone_valid,
    input logic [3:0][ 3:0] wdone_slot,
    input logic [3:0][ 1:0] wdone_line,

    input logic [7:0] flip,
    input logic       drain_done,

    input logic                          flip_commit_req,
    input logic                          flip_shoot_req,
    input logic                          flip_fault_req,
    input logic             [25:0]       flip_page,
    input logic             [ 3:0]       flip_tenant,
    input akm_remap_entry_t              flip_dest,
    input logic                          table_read_busy,
    input logic             [21:0]       table_read_line,
    input logic                          table_read_start,
    input logic             [21:0]       table_start_line,
    input logic                          quota_drop_head,
    input logic             [ 3:0]       quota_drop_tenant,
    input logic             [25:0]       quota_drop_page,
    input logic                          free_ready,
    input logic                          write_ready,
    input logic                          write_done,
    input logic                          write_err,
    input logic                          shoot_ready
);

  localparam int unsigned SLOTS = OPS;
  localparam int unsigned LINES = 4;
  localparam int unsigned LANES = NUM_BANKS;
  localparam int unsigned BUFFERS = 2;

  akm_mig_state_e [SLOTS-1:0] state;
  logic [SLOTS-1:0] demote;
  logic [SLOTS-1:0][PAGE_W-1:0] page;
  logic [SLOTS-1:0][TENANT_W-1:0] tenant;
  logic [SLOTS-1:0][FRAME_W-1:0] frame;
  logic [SLOTS-1:0] visible;
  akm_remap_entry_t [SLOTS-1:0] dest;
  logic [SLOTS-1:0] busy;
  logic [SLOTS-1:0] duplicate;
  logic [SLOTS-1:0] table_req;
  logic [SLOTS-1:0] take_req;
  logic [SLOTS-1:0] issue_req;
  logic [SLOTS-1:0][1:0] issue_line;
  logic [SLOTS-1:0][0:0] issue_buffer;
  logic [SLOTS-1:0] issue_raced;
  logic [SLOTS-1:0] write_req;
  logic [SLOTS-1:0][0:0] write_buffer;
  logic [SLOTS-1:0][1:0] write_line;
  logic [SLOTS-1:0][LINES-1:0] copied;
  logic [SLOTS-1:0][LINES-1:0] copy_busy;
  logic [SLOTS-1:0] commit_req;
  logic [SLOTS-1:0] shoot_req;
  logic [SLOTS-1:0] drop_req;
  akm_mig_drop_t [SLOTS-1:0] drop;
  logic [SLOTS-1:0] fault_req;
  logic [SLOTS-1:0] drain_req;
  logic [SLOTS-1:0] free_req;
  logic [SLOTS-1:0][LANES-1:0] write_seen;
  logic [SLOTS-1:0][LANES-1:0] write_proceed;
  logic [SLOTS-1:0][LANES-1:0] write_park;
  logic [SLOTS-1:0][LANES-1:0] slot_wdone;

  logic [MIG_SLOTS-1:0] commit_grant;
  logic [MIG_SLOTS-1:0] commit_done;
  logic [MIG_SLOTS-1:0] shoot_grant;
  logic [SLOTS-1:0] drop_grant;
  logic [MIG_SLOTS-1:0] fault_grant;
  logic [SLOTS-1:0] free_grant;

  logic [LANES-1:0] hit;
  logic [LANES-1:0][MIG_SLOT_W-1:0] hit_slot;
  logic [LANES-1:0] read_dest;
  logic [LANES-1:0] write_both;
  logic [LANES-1:0] write_wait;
  akm_remap_entry_t [LANES-1:0] answer_dest;

  // Copy path: a read asks the bank one cycle after its grant and is
  // answered by the bank in the next
  logic [SLOTS-1:0] query_first;
  logic [SLOTS-1:0] query_second;
  logic [SLOTS-1:0][1:0] query_line_first;
  logic [SLOTS-1:0][1:0] query_line_second;
  logic [SLOTS-1:0][0:0] query_buffer_first;
  logic [SLOTS-1:0][0:0] query_buffer_second;
  logic [SLOTS-1:0] query_raced;
  logic [SLOTS-1:0] query_held;
  logic [SLOTS-1:0] race_seen;

  for (genvar index = 0; index < SLOTS; index++) begin : g_dup
    assign busy[index] = (state[index] != SLOT_IDLE);

    always_comb begin
      duplicate[index] = 1'b0;
      for (int other = 0; other < int'(SLOTS); other++) begin
        if ((other != index) && busy[other] && (page[other] == page[index])) begin
          duplicate[index] = 1'b1;
        end
      end
    end
  end

  for (genvar index = 0; index < SLOTS; index++) begin : g_slot
    for (genvar lane = 0; lane < LANES; lane++) begin : g_wdone
      assign slot_wdone[index][lane] = wdone_valid[lane] &&
          (wdone_slot[lane] == MIG_SLOT_W'(index));
    end

    akm_mig_slot #(
        .LINES  (LINES),
        .BUFFERS(BUFFERS),
        .LANES  (LANES),
        .BACKOFF(3)
    ) u_slot (
        .clk(clk),
        .rst_n(rst_n),
        .alloc(alloc[index]),
        .alloc_demote(alloc_demote[index]),
        .alloc_page(alloc_page[index]),
        .alloc_tenant(TENANT_W'(index)),
        .alloc_frame(alloc_frame[index]),
        .duplicate(duplicate[index]),
        .state(state[index]),
        .demote(demote[index]),
        .page(page[index]),
        .tenant(tenant[index]),
        .frame(frame[index]),
        .visible(visible[index]),
        .dest(dest[index]),
        .table_req(table_req[index]),
        .table_grant(table_grant[index]),
        .table_rsp_valid(table_rsp_valid[index]),
        .table_rsp_err(table_rsp_err),
        .table_rsp_entry(table_entry),
        .take_req(take_req[index]),
        .take_grant(take_grant[index]),
        .take_refused(take_refused[index]),
        .take_done(take_done[index]),
        .take_err(take_err),
        .take_frame(take_frame),
        .issue_req(issue_req[index]),
        .issue_line(issue_line[index]),
        .issue_buffer(issue_buffer[index]),
        .issue_grant(issue_grant[index]),
        .issue_raced(issue_raced[index]),
        .query_done(query_second[index]),
        .query_busy(query_held[index]),
        .query_line(query_line_second[index]),
        .query_buffer(query_buffer_second[index]),
        .read_rsp_valid(read_rsp_valid[index]),
        .read_rsp_buffer(read_rsp_buffer),
        .read_rsp_err(read_rsp_err),
        .write_req(write_req[index]),
        .write_buffer(write_buffer[index]),
        .write_line(write_line[index]),
        .write_grant(write_grant[index]),
        .write_rsp_valid(write_rsp_valid[index]),
        .write_rsp_line(write_rsp_line),
        .write_rsp_err(write_rsp_err),
        .lane_write_seen(write_seen[index]),
        .lane_write_proceed(write_proceed[index]),
        .lane_write_park(write_park[index]),
        .lane_line(lookup_line),
        .wdone_valid(slot_wdone[index]),
        .wdone_line(wdone_line),
        .copied(copied[index]),
        .copy_busy(copy_busy[index]),
        .commit_req(commit_req[index]),
        .commit_grant(commit_grant[index]),
        .commit_done(commit_done[index]),
        .commit_err(write_err),
        .shoot_req(shoot_req[index]),
        .shoot_grant(shoot_grant[index]),
        .drop_req(drop_req[index]),
        .drop(drop[index]),
        .drop_grant(drop_grant[index]),
        .fault_req(fault_req[index]),
        .fault_grant(fault_grant[index]),
        .drain_req(drain_req[index]),
        .flip(flip[index]),
        .drain_done(drain_done),
        .free_req(free_req[index]),
        .free_grant(free_grant[index]),
        .wake_event()
    );
  end

  akm_mig_lookup #(
      .SLOTS(SLOTS),
      .LINES(LINES),
      .LANES(LANES)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_valid(lookup_valid),
      .lookup_page(lookup_page),
      .lookup_line(lookup_line),
      .lookup_write(lookup_write),
      .slot_visible(visible),
      .slot_page(page),
      .slot_copied(copied),
      .slot_copy_busy(copy_busy),
      .slot_dest(dest),
      .hit(hit),
      .slot(hit_slot),
      .read_dest(read_dest),
      .write_both(write_both),
      .write_wait(write_wait),
      .dest(answer_dest),
      .write_seen(write_seen),
      .write_proceed(write_proceed),
      .write_park(write_park)
  );

  // Retirement, with the flip slot's requests free
  akm_shootdown_if shootdown ();
  akm_fault_if fault ();
  akm_tier_stat_if stat ();

  assign shootdown.write_ready = write_ready;
  assign shootdown.write_done  = write_done;
  assign shootdown.write_err   = write_err;
  assign shootdown.shoot_ready = shoot_ready;

  akm_mig_retire u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .all_page({flip_page, page}),
      .all_tenant({flip_tenant, tenant}),
      .all_dest({flip_dest, dest}),
      .all_demote({1'b0, demote}),
      .slot_frame(frame),
      .commit_req({flip_commit_req, commit_req}),
      .commit_grant(commit_grant),
      .commit_done(commit_done),
      .shoot_req({flip_shoot_req, shoot_req}),
      .shoot_grant(shoot_grant),
      .table_read_busy(table_read_busy),
      .table_read_line(table_read_line),
      .table_read_start(table_read_start),
      .table_start_line(table_start_line),
      .table_read_hold(),
      .table_write_busy(),
      .table_write_line(),
      .drop_req(drop_req),
      .slot_drop(drop),
      .drop_grant(drop_grant),
      .refund_valid(),
      .refund_tenant(),
      .fault_req({flip_fault_req, fault_req}),
      .fault_grant(fault_grant),
      .quota_drop_head(quota_drop_head),
      .quota_drop_tenant(quota_drop_tenant),
      .quota_drop_page(quota_drop_page),
      .drop_valid(),
      .drop_tenant(),
      .drop_page(),
      .free_req(free_req),
      .free_grant(free_grant),
      .free_valid(),
      .free_ready(free_ready),
      .free_frame(),
      .free_tenant(),
      .shootdown(shootdown),
      .fault(fault),
      .stat(stat)
  );

  // A raced read is dropped at the bank query like one the buffer holds
  assign query_held = {SLOTS{query_busy}} | query_raced;

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Neighbour state kept by the harness
  logic [SLOTS-1:0] table_out;
  logic [SLOTS-1:0] take_out;
  logic [SLOTS-1:0][BUFFERS-1:0] read_out;
  logic [SLOTS-1:0][LINES-1:0] write_out;
  logic [SLOTS-1:0][LINES-1:0] lane_out;
  logic [SLOTS-1:0][LINES-1:0] source_only;
  logic table_write_out;
  logic [LANES-1:0] seen_hit;
  logic [LANES-1:0] seen_write;
  logic [LANES-1:0] seen_copied;
  logic [LANES-1:0] seen_busy;
  logic [LANES-1:0][MIG_SLOT_W-1:0] seen_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_out <= '0;
      take_out <= '0;
      read_out <= '0;
      write_out <= '0;
      lane_out <= '0;
      source_only <= '0;
      query_first <= '0;
      query_second <= '0;
      query_raced <= '0;
      race_seen <= '0;
      table_write_out <= 1'b0;
    end else begin
      query_first  <= issue_grant & issue_req;
      query_second <= query_first;
      query_raced  <= issue_raced;
      if (shootdown.write_valid && write_ready) begin
        table_write_out <= 1'b1;
      end
      if (write_done) begin
        table_write_out <= 1'b0;
      end
      for (int index = 0; index < int'(SLOTS); index++) begin
        query_line_first[index] <= issue_line[index];
        query_line_second[index] <= query_line_first[index];
        query_buffer_first[index] <= issue_buffer[index];
        query_buffer_second[index] <= query_buffer_first[index];
        race_seen[index] <= 1'b0;
        for (int lane = 0; lane < int'(LANES); lane++) begin
          if (issue_req[index] && issue_grant[index] && write_seen[index][lane] &&
              (lookup_line[lane] == issue_line[index])) begin
            race_seen[index] <= 1'b1;
          end
        end
        if (table_req[index] && table_grant[index]) begin
          table_out[index] <= 1'b1;
        end
        if (table_rsp_valid[index]) begin
          table_out[index] <= 1'b0;
        end
        if (take_req[index] && take_grant[index]) begin
          take_out[index] <= 1'b1;
        end
        if (take_done[index]) begin
          take_out[index] <= 1'b0;
        end
        if (query_second[index] && !query_held[index]) begin
          read_out[index][query_buffer_second[index]] <= 1'b1;
        end
        if (read_rsp_valid[index]) begin
          read_out[index][read_rsp_buffer] <= 1'b0;
        end
        if (write_req[index] && write_grant[index]) begin
          write_out[index][write_line[index]] <= 1'b1;
        end
        if (write_rsp_valid[index]) begin
          write_out[index][write_rsp_line] <= 1'b0;
        end
        for (int lane = 0; lane < int'(LANES); lane++) begin
          if (slot_wdone[index][lane]) begin
            lane_out[index][wdone_line[lane]] <= 1'b0;
            source_only[index][wdone_line[lane]] <= 1'b0;
          end
        end
        for (int lane = 0; lane < int'(LANES); lane++) begin
          if (write_proceed[index][lane]) begin
            lane_out[index][lookup_line[lane]] <= 1'b1;
            if (!copied[index][lookup_line[lane]]) begin
              source_only[index][lookup_line[lane]] <= 1'b1;
            end
          end
        end
        if ((state[index] == SLOT_IDLE) && alloc[index]) begin
          lane_out[index] <= '0;
          source_only[index] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      seen_hit[lane] <= 1'b0;
      seen_write[lane] <= lookup_write[lane];
      seen_copied[lane] <= 1'b0;
      seen_busy[lane] <= 1'b0;
      seen_slot[lane] <= '0;
      for (int index = 0; index < int'(SLOTS); index++) begin
        if (rst_n && lookup_valid[lane] && visible[index] &&
            (lookup_page[lane] == page[index])) begin
          seen_hit[lane] <= 1'b1;
          seen_copied[lane] <= copied[index][lookup_line[lane]];
          seen_busy[lane] <= copy_busy[index][lookup_line[lane]];
          seen_slot[lane] <= MIG_SLOT_W'(index);
        end
      end
    end
  end

  // What the neighbours can send: one copy grant and one memory answer per
  // cycle over all slots
  logic [2*SLOTS-1:0] grants;
  logic [3*SLOTS-1:0] answers;

  assign grants  = {issue_grant, write_grant};
  assign answers = {read_rsp_valid, write_rsp_valid, table_rsp_valid};

  always_comb begin
    if (rst_n) begin
      assume ((issue_grant & ~issue_req) == '0);
      assume ((write_grant & ~write_req) == '0);
      assume ((grants & (grants - 1'b1)) == '0);
      assume ((answers & (answers - 1'b1)) == '0);
      assume ((table_grant & ~table_req) == '0);
      assume ((take_grant & ~take_req) == '0);
      assume ((take_refused & ~take_req) == '0);
      assume ((flip & ~drain_req) == '0);
      assume ((table_rsp_valid & ~table_out) == '0);
      assume ((take_done & ~take_out) == '0);
      assume (!write_done || table_write_out);
      for (int index = 0; index < int'(SLOTS); index++) begin
        assume (!alloc[index] || (state[index] == SLOT_IDLE));
        assume (!read_rsp_valid[index] || read_out[index][read_rsp_buffer]);
        assume (!write_rsp_valid[index] || write_out[index][write_rsp_line]);
      end
      for (int lane = 0; lane < int'(LANES); lane++) begin
        assume (wdone_slot[lane] < SLOTS);
        assume (!wdone_valid[lane] || lane_out[wdone_slot[lane]][wdone_line[lane]]);
      end
      for (int lane = 0; lane < int'(LANES); lane++) begin
        for (int other = lane + 1; other < int'(LANES); other++) begin
          assume (!(wdone_valid[lane] && wdone_valid[other] &&
                    (wdone_slot[lane] == wdone_slot[other]) &&
                    (wdone_line[lane] == wdone_line[other])));
          assume (!(lookup_valid[lane] && lookup_valid[other] &&
                    (lookup_page[lane] == lookup_page[other]) &&
                    (lookup_line[lane] == lookup_line[other])));
        end
      end

      // A bank has one access per line in flight
      for (int lane = 0; lane < int'(LANES); lane++) begin
        for (int index = 0; index < int'(SLOTS); index++) begin
          assume (!(lookup_valid[lane] && lookup_write[lane] && visible[index] &&
                    (lookup_page[lane] == page[index]) && lane_out[index][lookup_line[lane]]));
        end
      end
    end
  end

  // Properties and helpers of every slot
  for (genvar index = 0; index < SLOTS; index++) begin : g_slot_prop
    akm_mig_state_e slot_state;
    logic copying;
    logic settled;
    logic fresh;
    logic committing;
    logic [BUFFERS-1:0] free;
    logic [BUFFERS-1:0] ready;
    logic [BUFFERS-1:0][1:0] line;
    logic [LINES-1:0] lane_busy;
    logic [LINES-1:0] held_lines;
    logic [LINES-1:0] raced_lines;
    logic candidate_valid;
    logic [1:0] candidate_line;
    logic [OUTSTANDING_W-1:0] outstanding;
    logic [OUTSTANDING_W-1:0] in_flight;

    assign slot_state = state[index];
    assign free = g_slot[index].u_slot.buffer_free;
    assign ready = g_slot[index].u_slot.buffer_ready;
    assign line = g_slot[index].u_slot.buffer_line;
    assign lane_busy = g_slot[index].u_slot.lane_busy;
    assign candidate_valid = g_slot[index].u_slot.candidate_valid;
    assign candidate_line = g_slot[index].u_slot.candidate_line;
    assign outstanding = g_slot[index].u_slot.outstanding;

    assign copying = (slot_state == SLOT_COPY);
    assign settled = (slot_state != SLOT_COPY) && (slot_state != SLOT_ABORT);
    assign fresh = (slot_state == SLOT_CHECK) || (slot_state == SLOT_READ) ||
        (slot_state == SLOT_TAKE) || (slot_state == SLOT_TAKE_WAIT);
    assign committing = (slot_state == SLOT_COMMIT) || (slot_state == SLOT_COMMIT_WAIT) ||
        (slot_state == SLOT_SHOOT);

    always_comb begin
      in_flight = '0;
      for (int buffer = 0; buffer < int'(BUFFERS); buffer++) begin
        in_flight = in_flight + OUTSTANDING_W'(read_out[index][buffer]);
      end
      for (int each = 0; each < int'(LINES); each++) begin
        in_flight = in_flight + OUTSTANDING_W'(write_out[index][each]);
      end
    end

    // Lines held by a copy: a taken buffer or a write to the destination
    always_comb begin
      held_lines = write_out[index];
      for (int buffer = 0; buffer < int'(BUFFERS); buffer++) begin
        if (!free[buffer]) begin
          held_lines[line[buffer]] = 1'b1;
        end
      end
    end

    // Lines of a raced read still in the bank query
    always_comb begin
      raced_lines = '0;
      if (issue_raced[index]) begin
        raced_lines[query_line_first[index]] = 1'b1;
      end
      if (query_second[index] && query_raced[index]) begin
        raced_lines[query_line_second[index]] = 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        commit_after_copy :
        assert (!committing || ((&copied[index]) && (lane_out[index] == '0)));
        copy_after_source_writes :
        assert (!(issue_req[index] && issue_grant[index]) ||
                (!source_only[index][issue_line[index]] && !lane_out[index][issue_line[index]]));
        copy_read_raced_marked : assert (!race_seen[index] || issue_raced[index]);
        copy_read_sent_alone :
        assert (!(query_second[index] && !query_held[index]) ||
                !lane_out[index][query_line_second[index]]);
        no_write_lost : assert ((source_only[index] & copied[index]) == '0);
      end
    end

    // Helpers
    always_comb begin
      if (rst_n) begin
        state_known : assert (slot_state <= SLOT_FREE);
        lane_out_matches : assert (lane_out[index] == lane_busy);
        source_only_in_lane : assert ((source_only[index] & ~lane_out[index]) == '0);
        race_seen_matches : assert (race_seen[index] == issue_raced[index]);
        raced_in_query :
        assert ((!issue_raced[index] || query_first[index]) &&
                (!query_raced[index] || query_second[index]));
        buffers_disjoint : assert ((free & ready) == '0);
        read_out_held : assert ((read_out[index] & (free | ready)) == '0);
        outstanding_count : assert (outstanding == in_flight);
        query_first_held :
        assert (!query_first[index] ||
                (!free[query_buffer_first[index]] && !ready[query_buffer_first[index]] &&
                 !read_out[index][query_buffer_first[index]] &&
                 (line[query_buffer_first[index]] == query_line_first[index])));
        query_second_held :
        assert (!query_second[index] ||
                (!free[query_buffer_second[index]] && !ready[query_buffer_second[index]] &&
                 !read_out[index][query_buffer_second[index]] &&
                 (line[query_buffer_second[index]] == query_line_second[index])));
        query_stages_apart :
        assert (!(query_first[index] && query_second[index]) ||
                (query_buffer_first[index] != query_buffer_second[index]));
        settled_quiet :
        assert (!settled || ((&free) && (read_out[index] == '0) && (write_out[index] == '0) &&
                             (lane_busy == '0)));
        fresh_clear : assert (!fresh || ((copied[index] == '0) && (copy_busy[index] == '0)));
        committing_clear : assert (!committing || (copy_busy[index] == '0));
        copy_busy_held : assert (!copying || (copy_busy[index] == held_lines));
        copied_not_busy : assert (!copying || ((copied[index] & copy_busy[index]) == '0));
        candidate_fresh :
        assert (!(copying && candidate_valid) ||
                (!copied[index][candidate_line] && !copy_busy[index][candidate_line]));
        write_alone : assert ((write_out[index] & lane_busy) == '0);
        copy_lines_apart : assert (free[0] || free[1] || (line[0] != line[1]));
      end
    end

    for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_buffer
      always_comb begin
        if (rst_n) begin
          copy_not_written : assert (free[buffer] || !write_out[index][line[buffer]]);
          copy_alone_unless_raced :
          assert (free[buffer] || !lane_busy[line[buffer]] || raced_lines[line[buffer]]);
        end
      end
    end
  end

  // One table write in flight, owned by the slot waiting for it
  for (genvar index = 0; index < SLOTS; index++) begin : g_retire_prop
    always_comb begin
      if (rst_n) begin
        commit_owned :
        assert ((state[index] == SLOT_COMMIT_WAIT) ==
                (u_retire.commit_busy && (u_retire.commit_slot == MIG_SLOT_W'(index))));
        shoot_owned :
        assert (!(u_retire.shoot_busy && (u_retire.shoot_slot == MIG_SLOT_W'(index))) ||
                (state[index] == SLOT_SHOOT));
        free_owned :
        assert (!(u_retire.free_busy && (u_retire.free_slot == MIG_SLOT_W'(index))) ||
                (state[index] == SLOT_FREE));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      retire_slots_known :
      assert ((u_retire.commit_slot < MIG_SLOTS) && (u_retire.shoot_slot < MIG_SLOTS) &&
              (u_retire.free_slot < SLOTS));
      table_write_sent : assert (!table_write_out || (u_retire.commit_busy && !u_retire.commit_sending));
      table_write_sending : assert (!u_retire.commit_sending || u_retire.commit_busy);
    end
  end

  // Reach: the cover task sees slot 0 commit
  always_comb begin
    if (rst_n) begin
      commit_reached : cover (state[0] == SLOT_SHOOT);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_prop
    always_comb begin
      if (rst_n) begin
        read_dest_copied : assert (!read_dest[lane] || seen_copied[lane]);
        write_both_copied : assert (!write_both[lane] || (seen_copied[lane] && seen_write[lane]));
        write_source_uncopied :
        assert (!(hit[lane] && seen_write[lane] && !write_wait[lane] && !write_both[lane]) ||
                (!seen_copied[lane] && !seen_busy[lane]));
        hit_matches : assert (hit[lane] == seen_hit[lane]);
      end
    end
  end

endmodule
