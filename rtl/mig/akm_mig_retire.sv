// Ends of the migration engine's page operations.
// The slots share one table write and one shootdown in flight, one drop, one
// fault and one frame return per cycle, and each is granted to the lowest
// requesting slot with the flip slot last. A commit is kept apart from the
// engine's table reads of its own table line, in both directions.
module akm_mig_retire
  import akm_pkg::*;
  import akm_mig_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             [MIG_SLOTS-1:0][  PAGE_W-1:0] all_page,
    input logic             [MIG_SLOTS-1:0][TENANT_W-1:0] all_tenant,
    input akm_remap_entry_t [MIG_SLOTS-1:0]               all_dest,
    input logic             [MIG_SLOTS-1:0]               all_demote,
    input logic             [      OPS-1:0][ FRAME_W-1:0] slot_frame,

    input  logic [MIG_SLOTS-1:0] commit_req,
    output logic [MIG_SLOTS-1:0] commit_grant,
    output logic [MIG_SLOTS-1:0] commit_done,
    input  logic [MIG_SLOTS-1:0] shoot_req,
    output logic [MIG_SLOTS-1:0] shoot_grant,

    input  logic                    table_read_busy,
    input  logic [TABLE_LINE_W-1:0] table_read_line,
    input  logic                    table_read_start,
    input  logic [TABLE_LINE_W-1:0] table_start_line,
    output logic [   MIG_SLOTS-1:0] table_read_hold,
    output logic                    table_write_busy,
    output logic [TABLE_LINE_W-1:0] table_write_line,

    input  logic          [      OPS-1:0] drop_req,
    input  akm_mig_drop_t [      OPS-1:0] slot_drop,
    output logic          [      OPS-1:0] drop_grant,
    output logic                          refund_valid,
    output logic          [ TENANT_W-1:0] refund_tenant,
    input  logic          [MIG_SLOTS-1:0] fault_req,
    output logic          [MIG_SLOTS-1:0] fault_grant,

    input logic                quota_drop_head,
    input logic [TENANT_W-1:0] quota_drop_tenant,
    input logic [  PAGE_W-1:0] quota_drop_page,

    output logic                drop_valid,
    output logic [TENANT_W-1:0] drop_tenant,
    output logic [  PAGE_W-1:0] drop_page,

    input  logic [OPS-1:0] free_req,
    output logic [OPS-1:0] free_grant,

    output logic                free_valid,
    input  logic                free_ready,
    output logic [ FRAME_W-1:0] free_frame,
    output logic [TENANT_W-1:0] free_tenant,

    akm_shootdown_if.mig shootdown,
    akm_fault_if.src fault,
    akm_tier_stat_if.mig stat
);

  // Remap table writes and shootdowns
  logic [MIG_SLOTS-1:0] commit_ready;
  logic commit_busy;
  logic commit_sending;
  logic [MIG_SLOT_W-1:0] commit_slot;
  logic commit_any;
  logic [MIG_SLOT_W-1:0] commit_index;
  logic shoot_busy;
  logic [MIG_SLOT_W-1:0] shoot_slot;
  logic shoot_any;
  logic [MIG_SLOT_W-1:0] shoot_index;
  logic [MIG_SLOTS-1:0][MIG_SLOTS-1:0] same_line;
  logic [MIG_SLOTS-1:0] commit_asked;
  logic [MIG_SLOTS-1:0] commit_waiting;

  // A commit waits while a table read of its line is out or granted in this
  // cycle, and a table read waits on the commit write in turn, so the remap
  // table line never has two of the engine's accesses in flight
  always_comb begin
    for (int index = 0; index < int'(MIG_SLOTS); index++) begin
      logic [TABLE_LINE_W-1:0] line;
      line = table_line_of(all_page[index]);
      commit_ready[index] = commit_req[index] &&
          !(table_read_busy && (line == table_read_line)) &&
          !(table_read_start && (line == table_start_line));
    end
  end

  // From the cycle after a commit asks, no new table read of its line is
  // granted. A read granted as the previous one answers would otherwise hold
  // the commit off again, and a stream of operations on one table line could
  // starve it. We register the requests but compare the pages of this cycle,
  // because the flip slot asks for its table read in the cycle after it loads
  // its page.
  always_comb begin
    same_line = '0;
    for (int index = 0; index < int'(MIG_SLOTS); index++) begin
      for (int other = index + 1; other < int'(MIG_SLOTS); other++) begin
        same_line[index][other] = (table_line_of(all_page[index]) ==
                                   table_line_of(all_page[other]));
        same_line[other][index] = same_line[index][other];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_asked <= '0;
    end else begin
      commit_asked <= commit_req;
    end
  end

  assign commit_waiting = commit_req & commit_asked;

  always_comb begin
    for (int index = 0; index < int'(MIG_SLOTS); index++) begin
      table_read_hold[index] = (same_line[index] & commit_waiting) != '0;
    end
  end

  assign table_write_busy = commit_busy;
  assign table_write_line = table_line_of(all_page[commit_slot]);

  assign commit_any   = |commit_ready;
  assign commit_index = first_slot(commit_ready);
  assign shoot_any    = |shoot_req;
  assign shoot_index  = first_slot(shoot_req);

  always_comb begin
    commit_grant = '0;
    commit_grant[commit_index] = commit_any && !commit_busy;
    commit_done = '0;
    commit_done[commit_slot] = commit_busy && shootdown.write_done;
    shoot_grant = '0;
    shoot_grant[shoot_slot] = shoot_busy && shootdown.shoot_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_busy <= 1'b0;
      commit_sending <= 1'b0;
      commit_slot <= '0;
      shoot_busy <= 1'b0;
      shoot_slot <= '0;
    end else begin
      if (commit_any && !commit_busy) begin
        commit_busy <= 1'b1;
        commit_sending <= 1'b1;
        commit_slot <= commit_index;
      end else if (shootdown.write_done) begin
        commit_busy <= 1'b0;
      end
      if (commit_sending && shootdown.write_ready) begin
        commit_sending <= 1'b0;
      end
      if (shoot_any && !shoot_busy) begin
        shoot_busy <= 1'b1;
        shoot_slot <= shoot_index;
      end else if (shoot_busy && shootdown.shoot_ready) begin
        shoot_busy <= 1'b0;
      end
    end
  end

  assign shootdown.write_valid = commit_sending && rst_n;
  assign shootdown.write_page  = all_page[commit_slot];
  assign shootdown.write_entry = all_dest[commit_slot];
  assign shootdown.shoot_valid = shoot_busy && rst_n;
  assign shootdown.shoot_page  = all_page[shoot_slot];

  // Drops, refunds and faults, one of each per cycle
  logic drop_any;
  logic [MIG_SLOT_W-1:0] drop_index;
  logic fault_any;
  logic [MIG_SLOT_W-1:0] fault_index;

  assign drop_any    = |drop_req;
  assign drop_index  = first_slot(MIG_SLOTS'(drop_req));
  assign fault_any   = |fault_req;
  assign fault_index = first_slot(fault_req);

  always_comb begin
    drop_grant = '0;
    drop_grant[COPY_SLOT_W'(drop_index)] = drop_any;
    fault_grant = '0;
    fault_grant[fault_index] = fault_any;
  end

  assign refund_valid  = drop_any && slot_drop[drop_index].refund;
  assign refund_tenant = all_tenant[drop_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid <= 1'b0;
      drop_tenant <= '0;
      drop_page <= '0;
      stat.mig_dropped <= 1'b0;
      fault.valid <= 1'b0;
      fault.fault <= '0;
    end else begin
      if (quota_drop_head) begin
        drop_valid <= 1'b1;
        drop_tenant <= quota_drop_tenant;
        drop_page <= quota_drop_page;
        stat.mig_dropped <= 1'b1;
      end else begin
        drop_valid <= drop_any && slot_drop[drop_index].report;
        drop_tenant <= all_tenant[drop_index];
        drop_page <= all_page[drop_index];
        stat.mig_dropped <= drop_any && slot_drop[drop_index].count;
      end
      fault.valid <= fault_any;
      fault.fault.kind <= (fault_index == MIG_SLOT_W'(MIG_FLIP_SLOT)) ? FLT_FLIP_ERR : FLT_COPY_ERR;
      fault.fault.source <= FSRC_MIG;
      fault.fault.tenant <= all_tenant[fault_index];
      fault.fault.line <= {all_page[fault_index], LINE_IN_PAGE_W'(0)};
    end
  end

  // Commits counted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.promoted <= 1'b0;
      stat.promoted_tenant <= '0;
      stat.demoted <= 1'b0;
      stat.demoted_tenant <= '0;
    end else begin
      stat.promoted <= shoot_busy && shootdown.shoot_ready && !all_demote[shoot_slot] &&
          (shoot_slot != MIG_SLOT_W'(MIG_FLIP_SLOT));
      stat.promoted_tenant <= all_tenant[shoot_slot];
      stat.demoted <= shoot_busy && shootdown.shoot_ready && all_demote[shoot_slot];
      stat.demoted_tenant <= all_tenant[shoot_slot];
    end
  end

  // Frames returned
  logic free_busy;
  logic [MIG_SLOT_W-1:0] free_slot;
  logic free_any;
  logic [MIG_SLOT_W-1:0] free_index;

  assign free_any   = |free_req;
  assign free_index = first_slot(MIG_SLOTS'(free_req));

  always_comb begin
    free_grant = '0;
    free_grant[COPY_SLOT_W'(free_slot)] = free_busy && free_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_busy <= 1'b0;
      free_slot <= '0;
    end else if (!free_busy && free_any) begin
      free_busy <= 1'b1;
      free_slot <= free_index;
    end else if (free_busy && free_ready) begin
      free_busy <= 1'b0;
    end
  end

  assign free_valid  = free_busy;
  assign free_frame  = slot_frame[free_slot];
  assign free_tenant = all_tenant[free_slot];

endmodule
