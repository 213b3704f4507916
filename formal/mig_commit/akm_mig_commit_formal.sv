// Formal harness for the copied bitmaps, lookup answers and commit of the
// migration engine: two slots of four lines each, two lanes, two buffers.
// Every input is free; assumptions keep the neighbours to what they can send.
module akm_mig_commit_formal
  import akm_pkg::*;
  import akm_mig_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [1:0]       alloc,
    input logic [1:0]       alloc_demote,
    input logic [1:0][25:0] alloc_page,
    input logic [1:0][21:0] alloc_frame,

    input logic [1:0] table_grant,
    input logic [1:0] table_rsp_valid,
    input logic       table_rsp_err,
    input logic       table_in_hbm,
    input logic [1:0] take_grant,
    input logic [1:0] take_done,
    input logic       take_err,

    input logic [1:0] issue_grant,
    input logic       query_busy,
    input logic [1:0] read_rsp_valid,
    input logic [0:0] read_rsp_buffer,
    input logic       read_rsp_err,
    input logic [1:0] write_grant,
    input logic [1:0] write_rsp_valid,
    input logic [1:0] write_rsp_line,
    input logic       write_rsp_err,

    input logic [1:0]       lookup_valid,
    input logic [1:0][25:0] lookup_page,
    input logic [1:0][ 1:0] lookup_line,
    input logic [1:0]       lookup_write,
    input logic [1:0]       wdone_valid,
    input logic [1:0]       wdone_slot,
    input logic [1:0][ 1:0] wdone_line,

    input logic [1:0] commit_grant,
    input logic [1:0] commit_done,
    input logic       commit_err,
    input logic [1:0] shoot_grant,
    input logic [1:0] drop_grant,
    input logic [1:0] fault_grant,
    input logic [1:0] flip,
    input logic       drain_done,
    input logic [1:0] free_grant
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned LINES = 4;
  localparam int unsigned LANES = 2;
  localparam int unsigned BUFFERS = 2;

  akm_mig_state_e [SLOTS-1:0] state;
  logic [SLOTS-1:0] demote;
  logic [SLOTS-1:0][PAGE_W-1:0] page;
  logic [SLOTS-1:0][TENANT_W-1:0] tenant;
  logic [SLOTS-1:0][FRAME_W-1:0] frame;
  logic [SLOTS-1:0] visible;
  akm_remap_entry_t [SLOTS-1:0] dest;
  logic [SLOTS-1:0] table_req;
  logic [SLOTS-1:0] take_req;
  logic [SLOTS-1:0] issue_req;
  logic [SLOTS-1:0][1:0] issue_line;
  logic [SLOTS-1:0][0:0] issue_buffer;
  logic [SLOTS-1:0] write_req;
  logic [SLOTS-1:0][0:0] write_buffer;
  logic [SLOTS-1:0][1:0] write_line;
  logic [SLOTS-1:0][LINES-1:0] copied;
  logic [SLOTS-1:0][LINES-1:0] copy_busy;
  logic [SLOTS-1:0] commit_req;
  logic [SLOTS-1:0] shoot_req;
  logic [SLOTS-1:0] drop_req;
  logic [SLOTS-1:0] fault_req;
  logic [SLOTS-1:0] drain_req;
  logic [SLOTS-1:0] free_req;
  logic [SLOTS-1:0] duplicate;
  logic [SLOTS-1:0][LANES-1:0] write_seen;
  logic [SLOTS-1:0][LANES-1:0] write_proceed;
  logic [SLOTS-1:0][LANES-1:0] write_park;
  logic [SLOTS-1:0][LANES-1:0] slot_wdone;

  logic [LANES-1:0] hit;
  logic [LANES-1:0][MIG_SLOT_W-1:0] hit_slot;
  logic [LANES-1:0] read_dest;
  logic [LANES-1:0] write_both;
  logic [LANES-1:0] write_wait;
  akm_remap_entry_t [LANES-1:0] answer_dest;

  // Bank query pipeline of the copy path: answer two cycles after the grant
  logic [SLOTS-1:0] query_first;
  logic [SLOTS-1:0] query_second;
  logic [SLOTS-1:0][1:0] query_line_first;
  logic [SLOTS-1:0][1:0] query_line_second;
  logic [SLOTS-1:0][0:0] query_buffer_first;
  logic [SLOTS-1:0][0:0] query_buffer_second;
  logic [SLOTS-1:0] issue_raced;
  logic [SLOTS-1:0] query_raced;
  logic [SLOTS-1:0] query_held;
  logic [SLOTS-1:0] race_seen;

  akm_remap_entry_t table_entry;

  always_comb begin
    table_entry = '0;
    table_entry.in_hbm = table_in_hbm;
    table_entry.frame = '0;
  end

  assign duplicate[0] = (state[1] != SLOT_IDLE) && (page[1] == page[0]);
  assign duplicate[1] = (state[0] != SLOT_IDLE) && (page[0] == page[1]);

  for (genvar index = 0; index < SLOTS; index++) begin : g_slot
    for (genvar lane = 0; lane < LANES; lane++) begin : g_wdone
      assign slot_wdone[index][lane] = wdone_valid[lane] && (wdone_slot[lane] == 1'(index));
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
        .take_refused(1'b0),
        .take_done(take_done[index]),
        .take_err(take_err),
        .take_frame(FRAME_W'(index + 1)),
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
        .commit_err(commit_err),
        .shoot_req(shoot_req[index]),
        .shoot_grant(shoot_grant[index]),
        .drop_req(drop_req[index]),
        .drop(),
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
  logic [SLOTS-1:0] commit_out;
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
      commit_out <= '0;
      query_first <= '0;
      query_second <= '0;
      query_raced <= '0;
      race_seen <= '0;
    end else begin
      query_first  <= issue_grant & issue_req;
      query_second <= query_first;
      query_raced  <= issue_raced;
      for (int index = 0; index < int'(SLOTS); index++) begin
        query_line_first[index] <= issue_line[index];
        query_line_second[index] <= query_line_first[index];
        query_buffer_first[index] <= issue_buffer[index];
        query_buffer_second[index] <= query_buffer_first[index];
        race_seen[index] <= issue_req[index] && issue_grant[index] &&
            ((write_seen[index][0] && (lookup_line[0] == issue_line[index])) ||
             (write_seen[index][1] && (lookup_line[1] == issue_line[index])));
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
        if (commit_req[index] && commit_grant[index]) begin
          commit_out[index] <= 1'b1;
        end
        if (commit_done[index]) begin
          commit_out[index] <= 1'b0;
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
      if (!rst_n) begin
        seen_write[lane] <= 1'b0;
      end
      seen_write[lane]  <= lookup_write[lane];
      seen_copied[lane] <= 1'b0;
      seen_busy[lane]   <= 1'b0;
      seen_slot[lane]   <= '0;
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

  // What the neighbours can send: one grant and one memory answer per cycle
  logic [3:0] grants;
  logic [5:0] answers;

  assign grants  = {issue_grant, write_grant};
  assign answers = {read_rsp_valid, write_rsp_valid, table_rsp_valid};

  always_comb begin
    if (rst_n) begin
      assume ((issue_grant & (issue_grant - 1'b1)) == '0);
      assume ((issue_grant & ~issue_req) == '0);
      assume ((write_grant & ~write_req) == '0);
      assume ((grants & (grants - 1'b1)) == '0);
      assume ((answers & (answers - 1'b1)) == '0);
      assume ((table_grant & ~table_req) == '0);
      assume ((take_grant & ~take_req) == '0);
      assume ((commit_grant & ~commit_req) == '0);
      assume ((shoot_grant & ~shoot_req) == '0);
      assume ((drop_grant & ~drop_req) == '0);
      assume ((fault_grant & ~fault_req) == '0);
      assume ((free_grant & ~free_req) == '0);
      assume ((flip & ~drain_req) == '0);
      assume ((table_rsp_valid & ~table_out) == '0);
      assume ((take_done & ~take_out) == '0);
      assume ((commit_done & ~commit_out) == '0);
      for (int index = 0; index < int'(SLOTS); index++) begin
        assume (!alloc[index] || (state[index] == SLOT_IDLE));
        assume (!alloc[index] || (alloc_demote[index] == (index == 1)));
        assume (!read_rsp_valid[index] || read_out[index][read_rsp_buffer]);
        assume (!write_rsp_valid[index] || write_out[index][write_rsp_line]);
      end
      for (int lane = 0; lane < int'(LANES); lane++) begin
        assume (!wdone_valid[lane] || lane_out[wdone_slot[lane]][wdone_line[lane]]);
        assume (wdone_slot[lane] < SLOTS);
      end
      assume (!(wdone_valid[0] && wdone_valid[1] && (wdone_slot[0] == wdone_slot[1]) &&
                (wdone_line[0] == wdone_line[1])));
      // A bank has one access per line in flight
      for (int lane = 0; lane < int'(LANES); lane++) begin
        for (int index = 0; index < int'(SLOTS); index++) begin
          assume (!(lookup_valid[lane] && lookup_write[lane] && visible[index] &&
                    (lookup_page[lane] == page[index]) && lane_out[index][lookup_line[lane]]));
        end
      end
      assume (!(lookup_valid[0] && lookup_valid[1] && (lookup_page[0] == lookup_page[1]) &&
                (lookup_line[0] == lookup_line[1])));
    end
  end

  // Properties
  for (genvar index = 0; index < SLOTS; index++) begin : g_slot_prop
    always_comb begin
      if (rst_n) begin
        commit_after_copy :
        assert (!((state[index] == SLOT_COMMIT) || (state[index] == SLOT_COMMIT_WAIT) ||
                  (state[index] == SLOT_SHOOT)) || ((&copied[index]) && (lane_out[index] == '0)));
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
  end

  // Reach of the bound: a commit is seen within the proof depth
  always_comb begin
    if (rst_n) begin
      commit_reached : cover ((state[0] == SLOT_SHOOT) || (state[1] == SLOT_SHOOT));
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
