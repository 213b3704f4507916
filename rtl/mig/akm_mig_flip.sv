// Bias flip slot of the migration engine.
// Requests from the banks and from FLIP_CMD are taken round robin while the
// slot is free, and a request for the running flip's page and direction is
// merged into it. A flip starts once no other slot holds its page and its
// tenant has a page of tokens, then reads the remap entry, has control drain
// the page, writes the new bias and shoots the page down under the fence.
module akm_mig_flip
  import akm_pkg::*;
  import akm_mig_pkg::*;
#(
    parameter int unsigned BANKS = NUM_BANKS
) (
    input logic clk,
    input logic rst_n,

    input  logic [BANKS-1:0]               bank_req_valid,
    input  logic [BANKS-1:0][  PAGE_W-1:0] bank_req_page,
    input  logic [BANKS-1:0][TENANT_W-1:0] bank_req_tenant,
    output logic [BANKS-1:0]               bank_req_ready,

    input  logic                cmd_valid,
    input  logic [  PAGE_W-1:0] cmd_page,
    input  logic                cmd_to_device,
    input  logic [TENANT_W-1:0] cmd_tenant,
    output logic                cmd_ready,
    output logic                cmd_done,
    output logic                cmd_err,

    input  logic             [        OPS-1:0]             slot_busy,
    input  logic             [        OPS-1:0][PAGE_W-1:0] slot_page,
    input  logic                                           alloc_last,
    input  logic             [NUM_TENANTS-1:0]             tokens_ok,
    output logic                                           start,
    output logic                                           busy,
    output logic                                           hold,
    output logic             [     PAGE_W-1:0]             page,
    output logic             [   TENANT_W-1:0]             tenant,
    output akm_remap_entry_t                               dest,

    output logic             table_req,
    input  logic             table_grant,
    input  logic             table_rsp_valid,
    input  logic             table_rsp_err,
    input  akm_remap_entry_t table_rsp_entry,

    output logic              drain_valid,
    input  logic              drain_ready,
    output logic [PAGE_W-1:0] drain_page,
    output logic              drain_to_device,
    input  logic              drain_done,

    output logic commit_req,
    input  logic commit_grant,
    input  logic commit_done,
    input  logic commit_err,
    output logic shoot_req,
    input  logic shoot_grant,
    output logic fault_req,
    input  logic fault_grant,

    output logic fence_valid,
    output logic wake,
    output logic wake_failed,
    output logic wake_to_device
);

  localparam int unsigned SOURCES = BANKS + 1;
  localparam int unsigned CMD_SOURCE = BANKS;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);

  akm_flip_state_e state;
  akm_flip_state_e state_next;
  logic to_device;
  logic software;
  logic failed;
  logic table_sent;
  logic checked;
  logic held;
  logic held_now;
  akm_remap_entry_t entry;

  logic [SOURCES-1:0] source_req;
  logic [SOURCES-1:0] source_grant;
  logic [SOURCE_W-1:0] source_index;
  logic source_any;
  logic accept;
  logic mergeable;
  logic [BANKS-1:0] bank_merge;
  logic cmd_merge;
  logic shot;

  // Intake
  assign source_req = {cmd_valid, bank_req_valid};
  assign accept = (state == FLIP_IDLE) && source_any && rst_n;

  akm_rr_arb #(
      .N(SOURCES)
  ) u_intake_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(source_req),
      .advance(accept),
      .grant(source_grant),
      .grant_idx(source_index),
      .grant_valid(source_any)
  );

  // Merges, never in a cycle that can end the flip
  assign mergeable = (state == FLIP_WAIT) || (state == FLIP_READ) || (state == FLIP_DRAIN) ||
      (state == FLIP_DRAINING) || (state == FLIP_COMMIT) || (state == FLIP_COMMIT_WAIT);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_merge[bank] = mergeable && !to_device && (bank_req_page[bank] == page);
    assign bank_req_ready[bank] = rst_n && (bank_merge[bank] || (accept && source_grant[bank]));
  end

  assign cmd_merge = mergeable && !software && (cmd_to_device == to_device) && (cmd_page == page);
  assign cmd_ready = rst_n && (cmd_merge || (accept && source_grant[CMD_SOURCE]));

  // Start
  always_comb begin
    held_now = 1'b0;
    for (int index = 0; index < int'(OPS); index++) begin
      if (slot_busy[index] && (slot_page[index] == page)) begin
        held_now = 1'b1;
      end
    end
  end

  assign start = (state == FLIP_WAIT) && checked && !held && tokens_ok[tenant] && !alloc_last;

  assign busy = (state != FLIP_IDLE);
  assign hold = busy && (state != FLIP_WAIT);
  assign shot = (state == FLIP_SHOOT) && shoot_grant;
  assign fence_valid = rst_n && hold && !shot && (state != FLIP_END);
  assign wake = rst_n && (shot || (state == FLIP_END));
  assign wake_failed = wake && failed;
  assign wake_to_device = to_device;
  assign cmd_done = wake && software;
  assign cmd_err = cmd_done && failed;

  assign table_req = (state == FLIP_READ) && !table_sent;
  assign drain_valid = rst_n && (state == FLIP_DRAIN);
  assign drain_page = page;
  assign drain_to_device = to_device;
  assign commit_req = (state == FLIP_COMMIT);
  assign shoot_req = (state == FLIP_SHOOT);
  assign fault_req = (state == FLIP_FAULT);

  always_comb begin
    dest = entry;
    dest.bias_dev = to_device;
  end

  // Flip steps
  always_comb begin
    state_next = state;
    unique case (state)
      FLIP_IDLE: begin
        if (accept) begin
          state_next = FLIP_WAIT;
        end
      end
      FLIP_WAIT: begin
        if (start) begin
          state_next = FLIP_READ;
        end
      end
      FLIP_READ: begin
        if (table_rsp_valid) begin
          if (table_rsp_err) begin
            state_next = FLIP_FAULT;
          end else if (table_rsp_entry.bias_dev == to_device) begin
            state_next = FLIP_END;
          end else begin
            state_next = FLIP_DRAIN;
          end
        end
      end
      FLIP_DRAIN: begin
        if (drain_ready) begin
          state_next = FLIP_DRAINING;
        end
      end
      FLIP_DRAINING: begin
        if (drain_done) begin
          state_next = FLIP_COMMIT;
        end
      end
      FLIP_COMMIT: begin
        if (commit_grant) begin
          state_next = FLIP_COMMIT_WAIT;
        end
      end
      FLIP_COMMIT_WAIT: begin
        if (commit_done) begin
          state_next = commit_err ? FLIP_FAULT : FLIP_SHOOT;
        end
      end
      FLIP_SHOOT: begin
        if (shoot_grant) begin
          state_next = FLIP_IDLE;
        end
      end
      FLIP_FAULT: begin
        if (fault_grant) begin
          state_next = FLIP_END;
        end
      end
      FLIP_END: state_next = FLIP_IDLE;
      default:  state_next = FLIP_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FLIP_IDLE;
      page <= '0;
      tenant <= '0;
      to_device <= 1'b0;
      software <= 1'b0;
      failed <= 1'b0;
      table_sent <= 1'b0;
      checked <= 1'b0;
      held <= 1'b0;
      entry <= '0;
    end else begin
      state <= state_next;

      // Bank requests always ask for host bias
      if (accept) begin
        if (source_grant[CMD_SOURCE]) begin
          page <= cmd_page;
          tenant <= cmd_tenant;
          to_device <= cmd_to_device;
          software <= 1'b1;
        end else begin
          page <= bank_req_page[source_index];
          tenant <= bank_req_tenant[source_index];
          to_device <= 1'b0;
          software <= 1'b0;
        end
        failed <= 1'b0;
        table_sent <= 1'b0;
      end else if (cmd_valid && cmd_merge) begin
        software <= 1'b1;
      end

      // The hold check describes the page of the previous cycle, so it is
      // trusted from the second cycle of the wait on
      checked <= (state == FLIP_WAIT);
      held <= held_now;

      if (table_req && table_grant) begin
        table_sent <= 1'b1;
      end
      if ((state == FLIP_READ) && table_rsp_valid) begin
        entry <= table_rsp_entry;
      end
      if (((state == FLIP_READ) && table_rsp_valid && table_rsp_err) ||
          ((state == FLIP_COMMIT_WAIT) && commit_done && commit_err)) begin
        failed <= 1'b1;
      end
    end
  end

endmodule
