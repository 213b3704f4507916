// Bias flip slot of the migration engine.
// Each tenant keeps one pending flip from the banks and control keeps one of
// its own, and a request that matches a pending or running flip is merged
// into it. The slot starts the pending flips round robin, each once no copy
// slot holds its page and its tenant has a page of tokens, then reads the
// remap entry, has control drain the page, writes the new bias and shoots
// the page down under the fence. A failed table write drains the page back.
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
    output logic [BANKS-1:0]               bank_req_refused,

    input  logic                cmd_valid,
    input  logic [  PAGE_W-1:0] cmd_page,
    input  logic                cmd_to_device,
    input  logic [TENANT_W-1:0] cmd_tenant,
    output logic                cmd_ready,
    output logic                cmd_done,
    output logic                cmd_err,

    input  logic             [        OPS-1:0]               slot_busy,
    input  logic             [        OPS-1:0][  PAGE_W-1:0] slot_page,
    input  logic                                             alloc_last,
    input  logic             [NUM_TENANTS-1:0]               tokens_ok,
    output logic                                             start,
    output logic             [   TENANT_W-1:0]               start_tenant,
    output logic                                             busy,
    output logic                                             hold,
    output logic             [     PAGE_W-1:0]               page,
    output logic             [   TENANT_W-1:0]               tenant,
    output akm_remap_entry_t                                 dest,
    output logic             [ FLIP_PENDING-1:0]             claim_valid,
    output logic             [ FLIP_PENDING-1:0][PAGE_W-1:0] claim_page,
    output logic             [NUM_TENANTS-1:0]               tenant_pending,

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

  localparam int unsigned INTAKE_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  akm_flip_state_e state;
  akm_flip_state_e state_next;
  logic to_device;
  logic software;
  logic failed;
  logic write_failed;
  logic table_sent;
  akm_remap_entry_t entry;
  logic shot;
  logic [PAGE_W-1:0] start_page;

  // Pending flips: one per tenant (always to host bias) and control's
  logic [NUM_TENANTS-1:0] pending;
  logic [NUM_TENANTS-1:0][PAGE_W-1:0] pending_page;
  logic [NUM_TENANTS-1:0] pending_software;
  logic control_pending;
  logic [PAGE_W-1:0] control_page;
  logic control_to_device;
  logic [TENANT_W-1:0] control_tenant;

  logic [FLIP_PENDING-1:0] entry_valid;
  logic [FLIP_PENDING-1:0][PAGE_W-1:0] entry_page;
  logic [FLIP_PENDING-1:0][TENANT_W-1:0] entry_tenant;

  always_comb begin
    for (int index = 0; index < int'(NUM_TENANTS); index++) begin
      entry_valid[index]  = pending[index];
      entry_page[index]   = pending_page[index];
      entry_tenant[index] = TENANT_W'(index);
    end
    entry_valid[FLIP_CONTROL]  = control_pending;
    entry_page[FLIP_CONTROL]   = control_page;
    entry_tenant[FLIP_CONTROL] = control_tenant;
  end

  // Bank intake, one request per cycle
  logic [BANKS-1:0] bank_grant;
  logic [INTAKE_W-1:0] bank_index;
  logic bank_any;
  logic [PAGE_W-1:0] intake_page;
  logic [TENANT_W-1:0] intake_tenant;
  logic intake_merged;
  logic intake_keep;
  logic intake_hold;
  logic [BANKS-1:0] bank_merged;
  logic [BANKS-1:0] bank_owner_pending;

  akm_rr_arb #(
      .N(BANKS)
  ) u_intake_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(bank_req_valid),
      .advance(rst_n && !intake_hold),
      .grant(bank_grant),
      .grant_idx(bank_index),
      .grant_valid(bank_any)
  );

  assign intake_page   = bank_req_page[bank_index];
  assign intake_tenant = bank_req_tenant[bank_index];

  // A bank request for the running flip's page and host bias is merged up
  // to the wake cycle itself, because the bank is woken by that same wake.
  // Every bank's request is compared before the pick, so the refusal at the
  // port waits for the grant only.
  always_comb begin
    for (int bank = 0; bank < int'(BANKS); bank++) begin
      bank_merged[bank] = (busy && !to_device && (page == bank_req_page[bank])) ||
          (control_pending && !control_to_device && (control_page == bank_req_page[bank]));
      for (int index = 0; index < int'(NUM_TENANTS); index++) begin
        if (pending[index] && (pending_page[index] == bank_req_page[bank])) begin
          bank_merged[bank] = 1'b1;
        end
      end
      bank_owner_pending[bank] = pending[bank_req_tenant[bank]];
    end
  end

  assign intake_merged = (bank_grant & bank_merged) != '0;
  assign intake_keep = bank_any && !intake_hold && !intake_merged && !pending[intake_tenant];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_req_ready[bank] = rst_n && bank_grant[bank] && !intake_hold;
    assign bank_req_refused[bank] = rst_n && bank_grant[bank] && !intake_hold &&
        !bank_merged[bank] && bank_owner_pending[bank];
  end

  // Control intake. A command merges into the running flip only while its
  // cmd_done is still ahead, and into a tenant's pending flip of its page.
  logic cmd_merge_running;
  logic [NUM_TENANTS-1:0] cmd_match;
  logic cmd_new;
  logic mergeable;

  assign mergeable = (state == FLIP_READ) || (state == FLIP_DRAIN) ||
      (state == FLIP_DRAINING) || (state == FLIP_COMMIT) || (state == FLIP_COMMIT_WAIT);
  assign cmd_merge_running = mergeable && !software && (cmd_to_device == to_device) &&
      (cmd_page == page);

  always_comb begin
    for (int index = 0; index < int'(NUM_TENANTS); index++) begin
      cmd_match[index] = !cmd_to_device && pending[index] && !pending_software[index] &&
          (pending_page[index] == cmd_page);
    end
  end

  assign cmd_new = !cmd_merge_running && (cmd_match == '0) && !control_pending;
  assign cmd_ready = rst_n && (cmd_merge_running || (cmd_match != '0) || cmd_new);

  // A new command to host bias holds the bank intake for its cycle. A bank
  // request for the same page then merges into it a cycle later. We hold
  // every bank rather than compare pages, because cmd_ready waited for the
  // intake pick and its page compare and missed timing.
  assign intake_hold = cmd_valid && !cmd_to_device && cmd_new;

  // Page hold of every pending flip, registered. An entry is trusted from
  // the second cycle after it was written.
  logic [FLIP_PENDING-1:0] held;
  logic [FLIP_PENDING-1:0] checked;
  logic [FLIP_PENDING-1:0] eligible;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int index = 0; index < int'(FLIP_PENDING); index++) begin
        logic hit;
        hit = 1'b0;
        for (int slot = 0; slot < int'(OPS); slot++) begin
          if (slot_busy[slot] && (slot_page[slot] == entry_page[index])) begin
            hit = 1'b1;
          end
        end
        held[index] <= hit;
      end
    end
  end

  always_comb begin
    for (int index = 0; index < int'(FLIP_PENDING); index++) begin
      claim_valid[index] = entry_valid[index] && tokens_ok[entry_tenant[index]];
      eligible[index] = claim_valid[index] && checked[index] && !held[index];
    end
    claim_page = entry_page;
    tenant_pending = pending;
    tenant_pending[control_tenant] = pending[control_tenant] || control_pending;
  end

  // Round robin over the eligible pending flips
  logic [FLIP_PENDING_W-1:0] pick_pointer;
  logic [FLIP_PENDING_W-1:0] pick;
  logic pick_any;

  always_comb begin
    logic upper_found;
    logic [FLIP_PENDING_W-1:0] upper;
    logic [FLIP_PENDING_W-1:0] lower;
    upper_found = 1'b0;
    pick_any = 1'b0;
    upper = '0;
    lower = '0;
    for (int index = int'(FLIP_PENDING) - 1; index >= 0; index--) begin
      if (eligible[index]) begin
        pick_any = 1'b1;
        lower = FLIP_PENDING_W'(index);
        if (FLIP_PENDING_W'(index) >= pick_pointer) begin
          upper_found = 1'b1;
          upper = FLIP_PENDING_W'(index);
        end
      end
    end
    pick = upper_found ? upper : lower;
  end

  assign start = (state == FLIP_IDLE) && pick_any && !alloc_last && rst_n;
  assign start_page = entry_page[pick];
  assign start_tenant = entry_tenant[pick];

  assign busy = (state != FLIP_IDLE);
  assign hold = busy;
  assign shot = (state == FLIP_SHOOT) && shoot_grant;
  assign fence_valid = rst_n && busy && !shot && (state != FLIP_END);
  assign wake = rst_n && (shot || (state == FLIP_END));
  assign wake_failed = wake && failed;
  assign wake_to_device = to_device;
  assign cmd_done = wake && software;
  assign cmd_err = cmd_done && failed;

  // The second drain of a failed table write goes the other way
  assign table_req = (state == FLIP_READ) && !table_sent;
  assign drain_valid = rst_n && ((state == FLIP_DRAIN) || (state == FLIP_REDRAIN));
  assign drain_page = page;
  assign drain_to_device = (state == FLIP_REDRAIN) ? !to_device : to_device;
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
          state_next = write_failed ? FLIP_REDRAIN : FLIP_END;
        end
      end
      FLIP_REDRAIN: begin
        if (drain_ready) begin
          state_next = FLIP_REDRAINING;
        end
      end
      FLIP_REDRAINING: begin
        if (drain_done) begin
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
      write_failed <= 1'b0;
      table_sent <= 1'b0;
      entry <= '0;
    end else begin
      state <= state_next;

      if (start) begin
        page <= start_page;
        tenant <= start_tenant;
        if (pick == FLIP_PENDING_W'(FLIP_CONTROL)) begin
          to_device <= control_to_device;
          software  <= 1'b1;
        end else begin
          to_device <= 1'b0;
          software  <= pending_software[pick[TENANT_W-1:0]] ||
              (cmd_valid && cmd_match[pick[TENANT_W-1:0]]);
        end
        failed <= 1'b0;
        write_failed <= 1'b0;
        table_sent <= 1'b0;
      end else if (cmd_valid && cmd_merge_running) begin
        software <= 1'b1;
      end

      if (table_req && table_grant) begin
        table_sent <= 1'b1;
      end
      if ((state == FLIP_READ) && table_rsp_valid) begin
        entry <= table_rsp_entry;
      end
      if ((state == FLIP_READ) && table_rsp_valid && table_rsp_err) begin
        failed <= 1'b1;
      end
      if ((state == FLIP_COMMIT_WAIT) && commit_done && commit_err) begin
        failed <= 1'b1;
        write_failed <= 1'b1;
      end
    end
  end

  // Pending flips
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      pending_page <= '0;
      pending_software <= '0;
      control_pending <= 1'b0;
      control_page <= '0;
      control_to_device <= 1'b0;
      control_tenant <= '0;
      checked <= '0;
      pick_pointer <= '0;
    end else begin
      if (start) begin
        if (pick == FLIP_PENDING_W'(FLIP_CONTROL)) begin
          control_pending <= 1'b0;
        end else begin
          pending[pick[TENANT_W-1:0]] <= 1'b0;
          pending_software[pick[TENANT_W-1:0]] <= 1'b0;
        end
        pick_pointer <= (pick == FLIP_PENDING_W'(FLIP_PENDING - 1)) ? '0 : pick + 1'b1;
      end

      if (intake_keep) begin
        pending[intake_tenant] <= 1'b1;
        pending_page[intake_tenant] <= intake_page;
        pending_software[intake_tenant] <= 1'b0;
      end

      if (cmd_valid && cmd_ready && !cmd_merge_running) begin
        if (cmd_match != '0) begin
          for (int index = 0; index < int'(NUM_TENANTS); index++) begin
            if (cmd_match[index] && !(start && (pick == FLIP_PENDING_W'(index)))) begin
              pending_software[index] <= 1'b1;
            end
          end
        end else begin
          control_pending <= 1'b1;
          control_page <= cmd_page;
          control_to_device <= cmd_to_device;
          control_tenant <= cmd_tenant;
        end
      end

      checked <= entry_valid;
    end
  end

endmodule
