// Starts of the migration engine's page operations and their frame takes.
// Eligibility of each tenant's head candidate is kept in flops and a round
// robin picks among the eligible tenants. A demotion from the CLOCK hand goes
// ahead of a promotion, and a flip's start blocks both. Promotions then take
// their frames at the frame port one at a time.
module akm_mig_start
  import akm_pkg::*;
  import akm_mig_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic promote_enable,
    input logic demote_enable,

    input  logic [NUM_TENANTS-1:0]             head_valid,
    input  logic [NUM_TENANTS-1:0][PAGE_W-1:0] head_page,
    output logic                               pop_valid,
    output logic [   TENANT_W-1:0]             pop_tenant,

    input  logic [NUM_TENANTS-1:0] avail,
    input  logic                   demote_valid,
    output logic                   demote_ready,
    input  logic [    FRAME_W-1:0] offer_frame,
    input  logic [     PAGE_W-1:0] offer_page,
    input  logic [   TENANT_W-1:0] offer_tenant,
    output logic [NUM_TENANTS-1:0] quota_wait,
    input  logic [NUM_TENANTS-1:0] quota_drop,

    output logic                frame_take_valid,
    output logic [TENANT_W-1:0] frame_take_tenant,
    output logic [  PAGE_W-1:0] frame_take_page,
    input  logic                frame_take_done,

    input logic           [        OPS-1:0]               slot_busy,
    input akm_mig_state_e [        OPS-1:0]               slot_state,
    input logic           [        OPS-1:0]               slot_demote,
    input logic           [        OPS-1:0][  PAGE_W-1:0] slot_page,
    input logic           [        OPS-1:0][TENANT_W-1:0] slot_tenant,
    input logic           [NUM_TENANTS-1:0]               tokens_ok,
    input logic           [NUM_TENANTS-1:0]               tokens_rich,
    input logic           [        OPS-1:0]               drop_req,

    input logic                                 flip_start,
    input logic [    TENANT_W-1:0]              flip_start_tenant,
    input logic                                 flip_busy,
    input logic [      PAGE_W-1:0]              flip_page,
    input logic [FLIP_PENDING-1:0]              claim_valid,
    input logic [FLIP_PENDING-1:0][PAGE_W-1:0] claim_page,
    input logic [ NUM_TENANTS-1:0]              tenant_pending,

    output logic [     OPS-1:0] alloc,
    output logic                alloc_demote,
    output logic [  PAGE_W-1:0] alloc_page,
    output logic [TENANT_W-1:0] alloc_tenant,
    output logic [ FRAME_W-1:0] alloc_frame,
    output logic                alloc_last,
    output logic                charge_valid,
    output logic [TENANT_W-1:0] charge_tenant,
    output logic [NUM_TENANTS-1:0] tokens_ready,

    output logic                quota_drop_head,
    output logic [TENANT_W-1:0] quota_drop_tenant,

    input  logic [OPS-1:0] take_req,
    output logic [OPS-1:0] take_grant,
    output logic [OPS-1:0] take_refused,
    output logic [OPS-1:0] take_done
);

  localparam int unsigned COUNT_W = $clog2(OPS + 1);

  // Per-tenant state of the slots, kept in flops
  logic [NUM_TENANTS-1:0] under_cap;
  logic [NUM_TENANTS-1:0] taking;
  logic [NUM_TENANTS-1:0] eligible;
  logic [NUM_TENANTS-1:0] frame_wait;
  logic promote_slot_free;
  logic [COPY_SLOT_W-1:0] promote_slot;

  assign promote_slot_free = !(&slot_busy[PROMOTE_SLOTS-1:0]);

  // A tenant with a flip pending keeps a page of tokens for it
  assign tokens_ready = tokens_rich | (tokens_ok & ~tenant_pending);

  // Heads whose page a pending flip with its tokens waits for, registered
  logic [NUM_TENANTS-1:0] head_claimed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_claimed <= '0;
    end else begin
      for (int tenant = 0; tenant < int'(NUM_TENANTS); tenant++) begin
        logic hit;
        hit = 1'b0;
        for (int index = 0; index < int'(FLIP_PENDING); index++) begin
          if (claim_valid[index] && (claim_page[index] == head_page[tenant])) begin
            hit = 1'b1;
          end
        end
        head_claimed[tenant] <= hit;
      end
    end
  end
  assign promote_slot = COPY_SLOT_W'(first_slot(MIG_SLOTS'(~slot_busy[PROMOTE_SLOTS-1:0])));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      under_cap <= '0;
      taking <= '0;
      eligible <= '0;
      frame_wait <= '0;
    end else begin
      for (int tenant = 0; tenant < int'(NUM_TENANTS); tenant++) begin
        logic [COUNT_W-1:0] count;
        logic before_frame;
        logic waits_frame;
        logic head_ready;
        count = '0;
        before_frame = 1'b0;
        waits_frame = 1'b0;
        for (int index = 0; index < int'(OPS); index++) begin
          if (slot_busy[index] && (slot_tenant[index] == TENANT_W'(tenant))) begin
            count = count + 1'b1;
            if (!slot_demote[index] && ((slot_state[index] == SLOT_CHECK) ||
                (slot_state[index] == SLOT_READ) || (slot_state[index] == SLOT_TAKE) ||
                (slot_state[index] == SLOT_TAKE_WAIT))) begin
              before_frame = 1'b1;
            end
            if (slot_state[index] == SLOT_TAKE) begin
              waits_frame = 1'b1;
            end
          end
        end
        // One promotion per tenant waits for its frame at a time, so a frame
        // offered to the tenant is still free for it when the take is made.
        // A head whose page has a flip waiting or running stays queued until
        // the flip ends, so a stream of copies cannot keep the flip out.
        head_ready = head_valid[tenant] && promote_enable &&
            (count < COUNT_W'(TENANT_CAP)) && tokens_ready[tenant] && !before_frame &&
            promote_slot_free && !(flip_busy && (head_page[tenant] == flip_page)) &&
            !head_claimed[tenant];
        under_cap[tenant] <= (count < COUNT_W'(TENANT_CAP));
        taking[tenant] <= waits_frame;
        eligible[tenant] <= head_ready && avail[tenant];
        frame_wait[tenant] <= (head_ready || waits_frame) && !avail[tenant];
      end
    end
  end

  assign quota_wait = frame_wait;

  // Round robin over the tenants with an eligible head
  logic [TENANT_W-1:0] pick_pointer;
  logic [NUM_TENANTS-1:0] pick_request;
  logic pick_any;
  logic [TENANT_W-1:0] pick_tenant;
  logic demote_take;
  logic promote_take;

  assign pick_request = eligible & head_valid;

  always_comb begin
    logic upper_found;
    logic [TENANT_W-1:0] upper;
    logic [TENANT_W-1:0] lower;
    upper_found = 1'b0;
    pick_any = 1'b0;
    upper = '0;
    lower = '0;
    for (int tenant = int'(NUM_TENANTS) - 1; tenant >= 0; tenant--) begin
      if (pick_request[tenant]) begin
        pick_any = 1'b1;
        lower = TENANT_W'(tenant);
        if (TENANT_W'(tenant) >= pick_pointer) begin
          upper_found = 1'b1;
          upper = TENANT_W'(tenant);
        end
      end
    end
    pick_tenant = upper_found ? upper : lower;
  end

  // We take the offer from a copy registered a cycle earlier, because the
  // page compares from the port missed timing. The allocator holds an offer
  // unchanged until it is taken or withdrawn.
  logic offer_held;
  logic [FRAME_W-1:0] demote_frame;
  logic [PAGE_W-1:0] demote_page;
  logic [TENANT_W-1:0] demote_tenant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_held <= 1'b0;
    end else begin
      offer_held <= demote_valid && !demote_take;
    end
  end

  always_ff @(posedge clk) begin
    if (demote_valid) begin
      demote_frame  <= offer_frame;
      demote_page   <= offer_page;
      demote_tenant <= offer_tenant;
    end
  end

  // Flips, demotions and promotions start in different cycles, never back to
  // back, and a flip goes first
  logic demote_claimed;
  logic demote_idle_ready;
  logic demote_offer_clear;

  always_comb begin
    demote_claimed = 1'b0;
    for (int index = 0; index < int'(FLIP_PENDING); index++) begin
      if (claim_valid[index] && (claim_page[index] == demote_page)) begin
        demote_claimed = 1'b1;
      end
    end
  end

  // Without an offer, ready only tells the allocator that the slot is free
  assign demote_idle_ready = demote_enable && !slot_busy[MIG_DEMOTE_SLOT] &&
      !alloc_last && !flip_start;
  assign demote_offer_clear = offer_held && tokens_ready[demote_tenant] &&
      under_cap[demote_tenant] && !(flip_busy && (demote_page == flip_page)) && !demote_claimed;
  assign demote_ready = demote_idle_ready && (!demote_valid || demote_offer_clear);
  assign demote_take = demote_valid && demote_ready;

  // Candidates the allocator gave up on
  logic [NUM_TENANTS-1:0] quota_drop_pending;
  logic quota_drop_any;
  logic [OPS-1:0] quota_drop_slot;
  logic quota_drop_act;

  always_comb begin
    quota_drop_any = 1'b0;
    quota_drop_tenant = '0;
    for (int tenant = int'(NUM_TENANTS) - 1; tenant >= 0; tenant--) begin
      if (quota_drop_pending[tenant]) begin
        quota_drop_any = 1'b1;
        quota_drop_tenant = TENANT_W'(tenant);
      end
    end
    quota_drop_slot = '0;
    for (int index = 0; index < int'(PROMOTE_SLOTS); index++) begin
      quota_drop_slot[index] = quota_drop_any && frame_wait[quota_drop_tenant] &&
          (slot_state[index] == SLOT_TAKE) && (slot_tenant[index] == quota_drop_tenant);
    end
    quota_drop_head = quota_drop_any && frame_wait[quota_drop_tenant] &&
        !taking[quota_drop_tenant] && head_valid[quota_drop_tenant] &&
        (drop_req == '0) && !alloc_last && !demote_take;
  end

  // The head is dropped only while we still report it waiting for a frame
  assign quota_drop_act = quota_drop_head || (quota_drop_slot != '0) ||
      (quota_drop_any && !frame_wait[quota_drop_tenant]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quota_drop_pending <= '0;
    end else begin
      for (int tenant = 0; tenant < int'(NUM_TENANTS); tenant++) begin
        if (quota_drop[tenant]) begin
          quota_drop_pending[tenant] <= 1'b1;
        end else if (quota_drop_act && (quota_drop_tenant == TENANT_W'(tenant))) begin
          quota_drop_pending[tenant] <= 1'b0;
        end
      end
    end
  end

  assign promote_take = pick_any && promote_slot_free && !alloc_last && !flip_start &&
      !demote_take && !quota_drop_head;

  always_comb begin
    alloc = '0;
    alloc_demote = demote_take;
    alloc_page = demote_take ? demote_page : head_page[pick_tenant];
    alloc_tenant = demote_take ? demote_tenant : pick_tenant;
    alloc_frame = demote_take ? demote_frame : '0;
    if (demote_take) begin
      alloc[MIG_DEMOTE_SLOT] = 1'b1;
    end else if (promote_take) begin
      alloc[promote_slot] = 1'b1;
    end
  end

  assign pop_valid = (promote_take || quota_drop_head) && rst_n;
  assign pop_tenant = quota_drop_head ? quota_drop_tenant : pick_tenant;
  assign charge_valid = flip_start || demote_take || promote_take;
  assign charge_tenant = flip_start ? flip_start_tenant : alloc_tenant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_last   <= 1'b0;
      pick_pointer <= '0;
    end else begin
      alloc_last <= flip_start || demote_take || promote_take || quota_drop_head;
      if (promote_take) begin
        pick_pointer <= pick_tenant + 1'b1;
      end
    end
  end

  // Frame takes, one at a time
  logic take_busy;
  logic [COPY_SLOT_W-1:0] take_slot;
  logic [OPS-1:0] take_ready;
  logic take_any;
  logic [COPY_SLOT_W-1:0] take_index;

  always_comb begin
    for (int index = 0; index < int'(OPS); index++) begin
      take_ready[index] = take_req[index] && avail[slot_tenant[index]] && !quota_drop_slot[index];
    end
  end

  assign take_any   = |take_ready;
  assign take_index = COPY_SLOT_W'(first_slot(MIG_SLOTS'(take_ready)));

  always_comb begin
    take_grant = '0;
    take_grant[take_index] = take_any && !take_busy;
    take_refused = quota_drop_slot;
    take_done = '0;
    take_done[take_slot] = take_busy && frame_take_done;
  end

  assign frame_take_valid  = take_any && !take_busy;
  assign frame_take_tenant = slot_tenant[take_index];
  assign frame_take_page   = slot_page[take_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_busy <= 1'b0;
      take_slot <= '0;
    end else if (frame_take_valid) begin
      take_busy <= 1'b1;
      take_slot <= take_index;
    end else if (frame_take_done) begin
      take_busy <= 1'b0;
    end
  end

endmodule
