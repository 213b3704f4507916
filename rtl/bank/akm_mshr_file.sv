// Line trackers of one bank: 128 tenant MSHRs and a few snoop-filter eviction
// trackers. Every transaction in flight on a line (fill, grant waiting for
// GoAck, snoop) holds exactly one tracker, and the pipeline finds it with a
// line compare over the flops. A fill tracker keeps its request and payload,
// and offers the request back to the pipeline once the line's data is in.
// Fill data lands in a buffer indexed by tracker.
module akm_mshr_file
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] mshr_min,
    input logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] mshr_max,

    input  logic [LINE_ADDR_W-1:0] lookup_line,
    output logic [   TRACKERS-1:0] lookup_match,

    output logic           [TRACKERS-1:0] valid,
    output akm_trk_entry_t                entry[TRACKERS],

    output logic                 tenant_free_any,
    output logic [TRACKER_W-1:0] tenant_free_idx,
    output logic                 special_free_any,
    output logic [TRACKER_W-1:0] special_free_idx,
    input  logic [ TENANT_W-1:0] quota_tenant,
    output logic                 quota_ok,
    output logic                 snoop_room,

    input logic                           alloc_valid,
    input logic           [TRACKER_W-1:0] alloc_idx,
    input akm_trk_entry_t                 alloc_entry,
    input logic                           free_valid,
    input logic           [TRACKER_W-1:0] free_idx,
    input logic                           hold_valid,
    input logic           [TRACKER_W-1:0] hold_idx,
    input logic                           update_valid,
    input logic           [TRACKER_W-1:0] update_idx,
    input akm_trk_entry_t                 update_entry,

    // Request payload of a fill tracker, or the dirty data of its snoop
    input  logic                      payload_we,
    input  logic         [MSHR_W-1:0] payload_waddr,
    input  akm_payload_t              payload_wdata,
    input  logic                      payload_re,
    input  logic         [MSHR_W-1:0] payload_raddr,
    output akm_payload_t              payload_rdata,

    // Fills ready to go back into the pipeline
    input  logic                 retry_allow,
    input  logic                 retry_allow_host,
    output logic                 retry_valid,
    output logic [TRACKER_W-1:0] retry_idx,
    input  logic                 retry_take,
    input  logic                 retry_back_valid,
    input  logic [TRACKER_W-1:0] retry_back_idx,
    input  logic                 retry_back_ready,
    input  logic                 resource_event,

    input  logic [NUM_TENANTS-1:0] lane_busy,
    output logic                 fill_req_valid,
    output logic [TRACKER_W-1:0] fill_req_idx,
    input  logic                 fill_req_take,

    input logic                 fill_rsp_valid,
    input logic [TRACKER_W-1:0] fill_rsp_idx,
    input logic                 fill_rsp_err,
    input logic [   DATA_W-1:0] fill_rsp_data,
    input logic                 fill_rsp_bias_dev,

    input  logic              data_re,
    input  logic [MSHR_W-1:0] data_raddr,
    output logic [DATA_W-1:0] data_rdata,

    output logic                 snoop_req_valid,
    output logic [TRACKER_W-1:0] snoop_req_idx,
    input  logic                 snoop_req_take,

    output logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] tenant_count,
    output logic [MSHR_COUNT_W-1:0] free_count
);

  logic [NUM_TENANTS-1:0] tenant_quota_ok;
  logic [MSHR_COUNT_W-1:0] reserved_count;
  logic [MSHR_COUNT_W-1:0] reserved_now;
  logic [MSHR_COUNT_W+TENANT_W-1:0] reserved_total;
  logic reserve_taken;
  logic reserve_given;

  logic [SNOOP_COUNT_W-1:0] snoops_out;
  logic [TRACKER_W-1:0] fill_pointer;
  logic [TRACKER_W-1:0] snoop_pointer;
  logic [TRACKERS-1:0] fill_pending;
  logic [TRACKERS-1:0] snoop_pending;
  logic alloc_tenant_pool;
  logic free_tenant_pool;
  logic alloc_snoop_kind;
  logic free_snoop_kind;
  logic [TENANT_W-1:0] free_tenant;
  logic update_from_snoop;
  logic update_to_snoop;
  logic [TRACKERS-1:0] in_pipe;
  logic [TRACKERS-1:0] blocked;
  logic [TRACKERS-1:0] retry_ready;
  logic [TRACKERS-1:0] retry_local;
  logic [TRACKER_W-1:0] retry_pointer;
  logic candidate_any_valid;
  logic [TRACKER_W-1:0] candidate_any_idx;
  logic candidate_local_valid;
  logic [TRACKER_W-1:0] candidate_local_idx;
  logic next_any_valid;
  logic [TRACKER_W-1:0] next_any_idx;
  logic next_local_valid;
  logic [TRACKER_W-1:0] next_local_idx;
  logic [TRACKER_W-1:0] offer_idx;
  logic offer_valid;
  logic fill_candidate_valid;
  logic [TRACKER_W-1:0] fill_candidate_idx;
  logic fill_next_valid;
  logic [TRACKER_W-1:0] fill_next_idx;

  // Line compare
  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      lookup_match[i] = valid[i] && entry[i].line == lookup_line;
    end
  end

  // Free entries, lowest first
  always_comb begin
    tenant_free_any  = 1'b0;
    tenant_free_idx  = '0;
    special_free_any = 1'b0;
    special_free_idx = '0;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      if (!valid[i]) begin
        tenant_free_any = 1'b1;
        tenant_free_idx = TRACKER_W'(i);
      end
    end
    for (int i = TRACKERS - 1; i >= MSHRS; i--) begin
      if (!valid[i]) begin
        special_free_any = 1'b1;
        special_free_idx = TRACKER_W'(i);
      end
    end
  end

  // Tenant reservation rule. The reserved total is summed over a cycle, so
  // it is corrected by the one take and one release of the cycle before.
  // Every tenant's rule is evaluated from the flops and the S3 tenant selects
  // one bit, because selecting the counts and limits first put a long buffer
  // chain on the tenant ahead of the compares.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_quota_ok[t] = tenant_count[t] < mshr_max[t] &&
          (tenant_count[t] < mshr_min[t] || free_count > reserved_now);
    end
  end

  assign quota_ok = tenant_quota_ok[quota_tenant];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_count <= '0;
    end else begin
      reserved_count <= (reserved_total > (MSHR_COUNT_W + TENANT_W)'(MSHRS)) ?
          MSHR_COUNT_W'(MSHRS) : MSHR_COUNT_W'(reserved_total);
    end
  end

  // Unused reservations summed as a balanced tree, since a running sum over
  // 16 tenants would chain 16 adders in one cycle
  always_comb begin
    logic [MSHR_COUNT_W+TENANT_W-1:0] level[2*NUM_TENANTS];
    for (int t = 0; t < NUM_TENANTS; t++) begin
      level[NUM_TENANTS+t] = (mshr_min[t] > tenant_count[t]) ?
          (MSHR_COUNT_W + TENANT_W)'(mshr_min[t] - tenant_count[t]) : '0;
    end
    for (int n = NUM_TENANTS - 1; n >= 1; n--) begin
      level[n] = level[2*n] + level[2*n+1];
    end
    level[0] = '0;
    reserved_total = level[1];
  end

  // A take below the minimum uses up one reserved MSHR, a release that
  // leaves the tenant at or below its minimum gives one back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_taken <= 1'b0;
      reserve_given <= 1'b0;
    end else begin
      logic same_tenant;
      same_tenant = alloc_tenant_pool && free_tenant_pool && alloc_entry.tenant == free_tenant;
      reserve_taken <= alloc_tenant_pool && !same_tenant &&
          tenant_count[alloc_entry.tenant] < mshr_min[alloc_entry.tenant];
      reserve_given <= free_tenant_pool && !same_tenant &&
          tenant_count[free_tenant] <= mshr_min[free_tenant];
    end
  end

  assign reserved_now = reserved_count - MSHR_COUNT_W'(reserve_taken) +
      MSHR_COUNT_W'(reserve_given);

  assign snoop_room = snoops_out < SNOOP_COUNT_W'(SNOOPS_MAX);

  // Counters
  assign alloc_tenant_pool = alloc_valid && alloc_idx < TRACKER_W'(MSHRS);
  assign free_tenant_pool = free_valid && free_idx < TRACKER_W'(MSHRS);
  assign alloc_snoop_kind = alloc_valid && is_snoop_kind(alloc_entry.kind);
  assign free_snoop_kind = free_valid && is_snoop_kind(entry[free_idx].kind);
  assign free_tenant = entry[free_idx].tenant;
  assign update_from_snoop = update_valid && is_snoop_kind(entry[update_idx].kind);
  assign update_to_snoop = update_valid && is_snoop_kind(update_entry.kind);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tenant_count <= '0;
      free_count   <= MSHR_COUNT_W'(MSHRS);
      snoops_out   <= '0;
    end else begin
      logic [SNOOP_COUNT_W-1:0] snoops_next;
      // A take and a release of one tenant in one cycle cancel
      if (alloc_tenant_pool && !(free_tenant_pool && free_tenant == alloc_entry.tenant)) begin
        tenant_count[alloc_entry.tenant] <= tenant_count[alloc_entry.tenant] + 1'b1;
      end
      if (free_tenant_pool && !(alloc_tenant_pool && free_tenant == alloc_entry.tenant)) begin
        tenant_count[free_tenant] <= tenant_count[free_tenant] - 1'b1;
      end
      if (alloc_tenant_pool && !free_tenant_pool) begin
        free_count <= free_count - 1'b1;
      end else if (free_tenant_pool && !alloc_tenant_pool) begin
        free_count <= free_count + 1'b1;
      end
      snoops_next = snoops_out + SNOOP_COUNT_W'(alloc_snoop_kind) + SNOOP_COUNT_W'(update_to_snoop);
      snoops_out <= snoops_next - SNOOP_COUNT_W'(free_snoop_kind) -
          SNOOP_COUNT_W'(update_from_snoop);
    end
  end

  // Entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      if (free_valid) begin
        valid[free_idx] <= 1'b0;
      end
      if (alloc_valid) begin
        valid[alloc_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry <= '{default: akm_trk_entry_t'(0)};
    end else begin
      if (fill_req_valid && fill_req_take) begin
        entry[fill_req_idx].need_fill <= 1'b0;
      end
      if (snoop_req_valid && snoop_req_take) begin
        entry[snoop_req_idx].need_snoop <= 1'b0;
      end
      if (fill_rsp_valid) begin
        entry[fill_rsp_idx].data_arrived <= 1'b1;
        entry[fill_rsp_idx].fill_err <= fill_rsp_err;
        entry[fill_rsp_idx].bias_valid <= 1'b1;
        entry[fill_rsp_idx].bias_dev <= fill_rsp_bias_dev;
      end
      if (hold_valid) begin
        entry[hold_idx].kind <= TRK_GO_HOLD;
      end
      if (update_valid) begin
        entry[update_idx] <= update_entry;
      end
      if (alloc_valid) begin
        entry[alloc_idx] <= alloc_entry;
      end
    end
  end

  // Fills back into the pipeline. One that had to wait for a buffer entry
  // stays blocked until a tracker or buffer entry is freed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pipe <= '0;
      blocked <= '0;
      retry_pointer <= '0;
    end else begin
      if (resource_event) begin
        blocked <= '0;
      end
      if (retry_valid && retry_take) begin
        in_pipe[retry_idx] <= 1'b1;
        retry_pointer <= retry_idx + 1'b1;
      end
      if (retry_back_valid) begin
        in_pipe[retry_back_idx] <= 1'b0;
        blocked[retry_back_idx] <= !retry_back_ready && !resource_event;
      end
      if (alloc_valid) begin
        in_pipe[alloc_idx] <= 1'b0;
        blocked[alloc_idx] <= 1'b0;
      end
    end
  end

  // Retry candidates are searched a cycle ahead, over the flops, and checked
  // again when S0 uses them. We keep one candidate of any source and one that
  // is not a host request, because S0 only knows late whether the grant queue
  // has room. The search skips the entries offered this cycle, so a candidate
  // taken now is not offered again next cycle.
  function automatic logic [TRACKERS-1:0] onehot(input logic valid_bit,
                                                 input logic [TRACKER_W-1:0] index);
    logic [TRACKERS-1:0] result;
    result = '0;
    if (valid_bit) begin
      result[index] = 1'b1;
    end
    return result;
  endfunction

  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      retry_ready[i] = valid[i] && !in_pipe[i] && !blocked[i] && entry[i].kind == TRK_FILL &&
          (entry[i].data_arrived || (entry[i].from_wbb && !entry[i].bias_only));
      retry_local[i] = retry_ready[i] && entry[i].src != SRC_HOST;
    end
  end

  always_comb begin
    logic [TRACKERS-1:0] offered;
    logic [TRACKERS-1:0] any_ready;
    logic [TRACKERS-1:0] local_ready;
    logic upper_any;
    logic upper_local;
    logic [TRACKER_W-1:0] upper_any_idx;
    logic [TRACKER_W-1:0] upper_local_idx;
    offered = onehot(candidate_any_valid, candidate_any_idx) |
        onehot(candidate_local_valid, candidate_local_idx);
    any_ready = retry_ready & ~offered;
    local_ready = retry_local & ~offered;
    upper_any = 1'b0;
    upper_local = 1'b0;
    upper_any_idx = '0;
    upper_local_idx = '0;
    next_any_valid = 1'b0;
    next_local_valid = 1'b0;
    next_any_idx = '0;
    next_local_idx = '0;
    for (int i = TRACKERS - 1; i >= 0; i--) begin
      if (any_ready[i]) begin
        next_any_valid = 1'b1;
        next_any_idx   = TRACKER_W'(i);
        if (TRACKER_W'(i) >= retry_pointer) begin
          upper_any = 1'b1;
          upper_any_idx = TRACKER_W'(i);
        end
      end
      if (local_ready[i]) begin
        next_local_valid = 1'b1;
        next_local_idx   = TRACKER_W'(i);
        if (TRACKER_W'(i) >= retry_pointer) begin
          upper_local = 1'b1;
          upper_local_idx = TRACKER_W'(i);
        end
      end
    end
    if (upper_any) begin
      next_any_idx = upper_any_idx;
    end
    if (upper_local) begin
      next_local_idx = upper_local_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_any_valid <= 1'b0;
      candidate_any_idx <= '0;
      candidate_local_valid <= 1'b0;
      candidate_local_idx <= '0;
    end else begin
      candidate_any_valid <= next_any_valid;
      candidate_any_idx <= next_any_idx;
      candidate_local_valid <= next_local_valid;
      candidate_local_idx <= next_local_idx;
    end
  end

  // S0 offers the candidate that the grant room allows, if it is still ready
  assign offer_valid = retry_allow_host ? candidate_any_valid : candidate_local_valid;
  assign offer_idx = retry_allow_host ? candidate_any_idx : candidate_local_idx;
  assign retry_valid = offer_valid && retry_allow && retry_ready[offer_idx] &&
      (retry_allow_host || entry[offer_idx].src != SRC_HOST);
  assign retry_idx = offer_idx;

  // Lane reads and snoops waiting to go, round-robin by index
  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      fill_pending[i]  = valid[i] && entry[i].need_fill;
      snoop_pending[i] = valid[i] && entry[i].need_snoop;
    end
  end

  // Fills of tenants that the lane reports busy wait here, where others can
  // pass them, rather than in the lane queue
  logic [TRACKERS-1:0] fill_busy;

  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      fill_busy[i] = lane_busy[entry[i].tenant];
    end
  end

  // The fill read is chosen a cycle ahead too, skipping the one offered now
  always_comb begin
    logic [TRACKERS-1:0] fill_search;
    logic upper_found;
    logic [TRACKER_W-1:0] upper_idx;
    fill_search = fill_pending & ~fill_busy & ~onehot(fill_candidate_valid, fill_candidate_idx);
    upper_found = 1'b0;
    upper_idx = '0;
    fill_next_valid = 1'b0;
    fill_next_idx = '0;
    for (int i = TRACKERS - 1; i >= 0; i--) begin
      if (fill_search[i]) begin
        fill_next_valid = 1'b1;
        fill_next_idx   = TRACKER_W'(i);
        if (TRACKER_W'(i) >= fill_pointer) begin
          upper_found = 1'b1;
          upper_idx   = TRACKER_W'(i);
        end
      end
    end
    if (upper_found) begin
      fill_next_idx = upper_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_candidate_valid <= 1'b0;
      fill_candidate_idx   <= '0;
    end else begin
      fill_candidate_valid <= fill_next_valid;
      fill_candidate_idx   <= fill_next_idx;
    end
  end

  assign fill_req_valid = fill_candidate_valid && fill_pending[fill_candidate_idx];
  assign fill_req_idx   = fill_candidate_idx;

  always_comb begin
    logic upper_found;
    logic lower_found;
    logic [TRACKER_W-1:0] upper_idx;
    logic [TRACKER_W-1:0] lower_idx;
    upper_found = 1'b0;
    lower_found = 1'b0;
    upper_idx   = '0;
    lower_idx   = '0;
    for (int i = TRACKERS - 1; i >= 0; i--) begin
      if (snoop_pending[i]) begin
        lower_found = 1'b1;
        lower_idx   = TRACKER_W'(i);
        if (TRACKER_W'(i) >= snoop_pointer) begin
          upper_found = 1'b1;
          upper_idx   = TRACKER_W'(i);
        end
      end
    end
    snoop_req_valid = lower_found;
    snoop_req_idx   = upper_found ? upper_idx : lower_idx;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_pointer  <= '0;
      snoop_pointer <= '0;
    end else begin
      if (fill_req_valid && fill_req_take) begin
        fill_pointer <= fill_req_idx + 1'b1;
      end
      if (snoop_req_valid && snoop_req_take) begin
        snoop_pointer <= snoop_req_idx + 1'b1;
      end
    end
  end

  // Fill data buffer
  akm_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(MSHRS)
  ) u_fill_data (
      .clk(clk),
      .we(fill_rsp_valid),
      .waddr(fill_rsp_idx[MSHR_W-1:0]),
      .wdata(fill_rsp_data),
      .re(data_re),
      .raddr(data_raddr),
      .rdata(data_rdata)
  );

  akm_ram_1r1w #(
      .WIDTH($bits(akm_payload_t)),
      .DEPTH(MSHRS)
  ) u_payload (
      .clk(clk),
      .we(payload_we),
      .waddr(payload_waddr),
      .wdata(payload_wdata),
      .re(payload_re),
      .raddr(payload_raddr),
      .rdata(payload_rdata)
  );

endmodule
