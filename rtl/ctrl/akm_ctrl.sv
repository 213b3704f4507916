// Control: APB register file, per-tenant configuration, start-up gating,
// fault queue with interrupt, per-tenant and tiering counters, software bias
// flips and the probe engine shared by range flushes and flip drains.
// Registers are read in the APB setup phase and presented in the access
// phase, and writes take effect at the end of the access phase.
module akm_ctrl
  import akm_pkg::*;
  import akm_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq,

    output logic [NUM_HOST_PORTS-1:0] hl_link_up,
    input  logic [NUM_HOST_PORTS-1:0] hl_host_ready,

    akm_cfg_if.ctrl cfg,
    akm_bank_stat_if.ctrl stat[NUM_BANKS],
    akm_tier_stat_if.ctrl tier,
    akm_line_req_if.src probe[NUM_BANKS],
    akm_fault_if.ctrl fault[NUM_FAULT_SOURCES],
    akm_flip_ctrl_if.ctrl flip
);

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h414B_4D01;
  localparam logic [MSHR_COUNT_W-1:0] RESET_MSHR_MAX = MSHR_COUNT_W'(MSHRS);
  localparam int unsigned INT_BITS = 3;
  localparam int unsigned INT_FAULT = 0;
  localparam int unsigned INT_FLUSH_DONE = 1;
  localparam int unsigned INT_OVERFLOW = 2;
  localparam int unsigned FAULT_COUNT_W = $clog2(FAULT_DEPTH + 1);
  localparam int unsigned TIER_CTRL_BITS = 2;
  localparam int unsigned FLIP_START = 0;
  localparam int unsigned FLIP_TO_DEVICE = 1;
  localparam int unsigned FLIP_TENANT_LSB = 4;
  localparam int unsigned FLIP_BUSY = 0;
  localparam int unsigned FLIP_DONE = 1;
  localparam int unsigned FLIP_ERROR = 2;
  localparam int unsigned QUEUE_INPUTS = NUM_FAULT_SOURCES + 1;
  localparam int unsigned QUEUE_WIDTH = $bits(akm_fault_t) + 1;

  // Flattened unit interfaces
  logic [NUM_BANKS-1:0] bank_hit;
  logic [NUM_BANKS-1:0] bank_miss;
  logic [NUM_BANKS-1:0][TENANT_W-1:0] bank_tenant;
  logic [NUM_BANKS-1:0] bank_probe_done;
  logic [NUM_BANKS-1:0] bank_init_done;
  logic [NUM_BANKS-1:0] probe_valid;
  logic [NUM_BANKS-1:0] probe_ready;
  akm_line_req_t probe_req[NUM_BANKS];
  logic [NUM_FAULT_SOURCES-1:0] fault_valid;
  logic [NUM_FAULT_SOURCES-1:0] fault_marker;
  akm_fault_t [NUM_FAULT_SOURCES-1:0] fault_in;
  logic refusal_valid;
  akm_fault_t refusal;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_hit[b] = stat[b].hit;
    assign bank_miss[b] = stat[b].miss;
    assign bank_tenant[b] = stat[b].tenant;
    assign bank_probe_done[b] = stat[b].probe_done;
    assign bank_init_done[b] = stat[b].init_done;
    assign probe[b].valid = probe_valid[b] && rst_n;
    assign probe[b].req = probe_req[b];
    assign probe_ready[b] = probe[b].ready;
  end

  // Fault capture
  // The reports are registered before the queue ranks them, because ranking
  // 16 reports takes most of a cycle. A report of type NONE stands for one
  // that its source had to drop.
  for (genvar i = 0; i < NUM_FAULT_SOURCES; i++) begin : g_fault
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fault_marker[i] <= 1'b0;
        fault_valid[i]  <= 1'b0;
      end else begin
        fault_marker[i] <= fault[i].valid && (fault[i].fault.kind == FLT_NONE);
        fault_valid[i]  <= fault[i].valid && (fault[i].fault.kind != FLT_NONE);
      end
    end

    always_ff @(posedge clk) begin
      fault_in[i] <= fault[i].fault;
    end
  end

  // APB phases
  logic apb_enable_q;
  logic transfer_done;
  logic write_strobe;
  logic capture;
  logic [APB_DATA_W-1:0] read_data;
  logic address_mapped;
  logic slverr_q;
  logic limit_refused;
  logic refused_q;

  assign apb_pready = apb_enable_q && rst_n;
  assign transfer_done = apb_psel && apb_penable && apb_pready;
  assign write_strobe = transfer_done && apb_pwrite && address_mapped && !refused_q;
  assign capture = apb_psel && !transfer_done;
  assign apb_pslverr = transfer_done && (slverr_q || refused_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_enable_q <= 1'b0;
      slverr_q <= 1'b0;
      refused_q <= 1'b0;
      apb_prdata <= '0;
    end else begin
      apb_enable_q <= 1'b1;
      if (capture) begin
        slverr_q   <= !address_mapped;
        refused_q  <= apb_pwrite && limit_refused;
        apb_prdata <= (address_mapped && !apb_pwrite) ? read_data : '0;
      end
    end
  end

  // Address decode
  logic tenant_space;
  logic [TENANT_W-1:0] tenant_index;
  logic [5:0] tenant_offset;

  assign tenant_space  = (apb_paddr[15:12] == TENANT_PAGE) && (apb_paddr[11:10] == 2'b00);
  assign tenant_index  = apb_paddr[9:6];
  assign tenant_offset = apb_paddr[5:0];

  always_comb begin
    address_mapped = 1'b0;
    if (apb_paddr[1:0] == 2'b00) begin
      if (tenant_space) begin
        case (tenant_offset)
          TENANT_WAY_MASK, TENANT_MSHR_MIN, TENANT_MSHR_MAX, TENANT_HITS, TENANT_MISSES,
          TENANT_PROMOTIONS, TENANT_DEMOTIONS, TENANT_HOT_THRESHOLD, TENANT_HOT_QUOTA,
          TENANT_FRAME_QUOTA, TENANT_FRAME_MIN, TENANT_INGRESS_RATE, TENANT_INGRESS_DEPTH,
          TENANT_MIG_RATE, TENANT_MIG_DEPTH:
          address_mapped = 1'b1;
          default: address_mapped = 1'b0;
        endcase
      end else begin
        case (apb_paddr)
          ADDR_ID, ADDR_STATUS, ADDR_REMAP_BASE, ADDR_FRAME_TABLE_BASE, ADDR_BITMAP_BASE,
          ADDR_FRAME_FIRST, ADDR_FRAME_COUNT, ADDR_INT_STATUS, ADDR_INT_ENABLE,
          ADDR_FAULT_COUNT, ADDR_FAULT_INFO, ADDR_FAULT_LINE, ADDR_FAULT_POP, ADDR_FLUSH_LO,
          ADDR_FLUSH_HI, ADDR_FLUSH_CMD, ADDR_FLIP_PAGE, ADDR_FLIP_CMD, ADDR_FLIP_STATUS,
          ADDR_TIER_CTRL, ADDR_EPOCH_CYCLES, ADDR_FREE_WATERMARK, ADDR_ALLOC_STATUS,
          ADDR_DROPPED_CANDIDATES, ADDR_UNTRACKED:
          address_mapped = 1'b1;
          default: address_mapped = 1'b0;
        endcase
      end
    end
  end

  // Start-up
  logic init_done_q;
  logic [NUM_HOST_PORTS-1:0] host_ready_seen;
  logic traffic_enable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      host_ready_seen <= '0;
      traffic_enable_q <= 1'b0;
    end else begin
      init_done_q <= (&bank_init_done) && tier.hot_ready;
      host_ready_seen <= host_ready_seen | hl_host_ready;
      traffic_enable_q <= init_done_q && (&host_ready_seen);
    end
  end

  assign hl_link_up = {NUM_HOST_PORTS{init_done_q}};

  // Region and flush range registers
  logic [FRAME_W-1:0] remap_base;
  logic [FRAME_W-1:0] frame_table_base;
  logic [FRAME_W-1:0] bitmap_base;
  logic [FRAME_W-1:0] frame_first;
  logic [FRAME_W:0] frame_count;
  logic [LINE_ADDR_W-1:0] flush_lo;
  logic [LINE_ADDR_W-1:0] flush_hi;
  logic [INT_BITS-1:0] int_enable;
  logic [PAGE_W-1:0] flip_page;
  logic [TIER_CTRL_BITS-1:0] tier_ctrl;
  logic [EPOCH_W-1:0] epoch_cycles;
  logic [FRAME_COUNT_W-1:0] free_watermark;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remap_base <= RESET_REMAP_BASE;
      frame_table_base <= RESET_FRAME_TABLE_BASE;
      bitmap_base <= RESET_BITMAP_BASE;
      frame_first <= RESET_FRAME_FIRST;
      frame_count <= RESET_FRAME_COUNT;
      flush_lo <= '0;
      flush_hi <= '0;
      int_enable <= '0;
      flip_page <= '0;
      tier_ctrl <= '0;
      epoch_cycles <= RESET_EPOCH_CYCLES;
      free_watermark <= RESET_FREE_WATERMARK;
    end else if (write_strobe) begin
      case (apb_paddr)
        ADDR_REMAP_BASE: remap_base <= apb_pwdata[FRAME_W-1:0];
        ADDR_FRAME_TABLE_BASE: frame_table_base <= apb_pwdata[FRAME_W-1:0];
        ADDR_BITMAP_BASE: bitmap_base <= apb_pwdata[FRAME_W-1:0];
        ADDR_FRAME_FIRST: frame_first <= apb_pwdata[FRAME_W-1:0];
        ADDR_FRAME_COUNT: frame_count <= apb_pwdata[FRAME_W:0];
        ADDR_FLUSH_LO: flush_lo <= apb_pwdata;
        ADDR_FLUSH_HI: flush_hi <= apb_pwdata;
        ADDR_INT_ENABLE: int_enable <= apb_pwdata[INT_BITS-1:0];
        ADDR_FLIP_PAGE: flip_page <= apb_pwdata[PAGE_W-1:0];
        ADDR_TIER_CTRL: tier_ctrl <= apb_pwdata[TIER_CTRL_BITS-1:0];
        ADDR_EPOCH_CYCLES: epoch_cycles <= apb_pwdata[EPOCH_W-1:0];
        ADDR_FREE_WATERMARK: free_watermark <= apb_pwdata[FRAME_COUNT_W-1:0];
        default: ;
      endcase
    end
  end

  // Software flips
  logic flip_start;
  logic flip_busy;
  logic flip_done;
  logic flip_error;
  logic flip_cmd_valid;
  logic [PAGE_W-1:0] flip_cmd_page;
  logic flip_cmd_to_device;
  logic [TENANT_W-1:0] flip_cmd_tenant;

  assign flip_start = write_strobe && (apb_paddr == ADDR_FLIP_CMD) && apb_pwdata[FLIP_START]
      && !flip_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_busy <= 1'b0;
      flip_done <= 1'b0;
      flip_error <= 1'b0;
      flip_cmd_valid <= 1'b0;
      flip_cmd_page <= '0;
      flip_cmd_to_device <= 1'b0;
      flip_cmd_tenant <= '0;
    end else if (flip_start) begin
      flip_busy <= 1'b1;
      flip_done <= 1'b0;
      flip_error <= 1'b0;
      flip_cmd_valid <= 1'b1;
      flip_cmd_page <= flip_page;
      flip_cmd_to_device <= apb_pwdata[FLIP_TO_DEVICE];
      flip_cmd_tenant <= apb_pwdata[FLIP_TENANT_LSB+:TENANT_W];
    end else begin
      if (flip_cmd_valid && flip.cmd_ready) begin
        flip_cmd_valid <= 1'b0;
      end
      if (flip_busy && flip.cmd_done) begin
        flip_busy  <= 1'b0;
        flip_done  <= 1'b1;
        flip_error <= flip.cmd_err;
      end
    end
  end

  assign flip.cmd_valid = flip_cmd_valid && rst_n;
  assign flip.cmd_page = flip_cmd_page;
  assign flip.cmd_to_device = flip_cmd_to_device;
  assign flip.cmd_tenant = flip_cmd_tenant;

  // Per-tenant tables
  logic [NUM_TENANTS-1:0][BANK_WAYS-1:0] way_mask;
  logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] mshr_min;
  logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] mshr_max;
  logic [NUM_TENANTS-1:0][HOT_COUNT_W-1:0] hot_threshold;
  logic [NUM_TENANTS-1:0][HOT_QUOTA_W-1:0] hot_quota;
  logic [NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] frame_quota;
  logic [NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] frame_min;
  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] ingress_rate;
  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] ingress_depth;
  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] mig_rate;
  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] mig_depth;
  logic tenant_write;

  assign tenant_write = write_strobe && tenant_space;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      way_mask <= '1;
      mshr_min <= '0;
      mshr_max <= {NUM_TENANTS{RESET_MSHR_MAX}};
      hot_threshold <= {NUM_TENANTS{RESET_HOT_THRESHOLD}};
      hot_quota <= {NUM_TENANTS{RESET_HOT_QUOTA}};
      frame_quota <= '0;
      frame_min <= '0;
      ingress_rate <= '0;
      ingress_depth <= '0;
      mig_rate <= '0;
      mig_depth <= '0;
    end else if (tenant_write) begin
      case (tenant_offset)
        TENANT_WAY_MASK: way_mask[tenant_index] <= apb_pwdata[BANK_WAYS-1:0];
        TENANT_MSHR_MIN: mshr_min[tenant_index] <= apb_pwdata[MSHR_COUNT_W-1:0];
        TENANT_MSHR_MAX: mshr_max[tenant_index] <= apb_pwdata[MSHR_COUNT_W-1:0];
        TENANT_HOT_THRESHOLD: hot_threshold[tenant_index] <= apb_pwdata[HOT_COUNT_W-1:0];
        TENANT_HOT_QUOTA: hot_quota[tenant_index] <= apb_pwdata[HOT_QUOTA_W-1:0];
        TENANT_FRAME_QUOTA: frame_quota[tenant_index] <= apb_pwdata[FRAME_COUNT_W-1:0];
        TENANT_FRAME_MIN: frame_min[tenant_index] <= apb_pwdata[FRAME_COUNT_W-1:0];
        TENANT_INGRESS_RATE: ingress_rate[tenant_index] <= apb_pwdata[TOKEN_W-1:0];
        TENANT_INGRESS_DEPTH: ingress_depth[tenant_index] <= apb_pwdata[TOKEN_W-1:0];
        TENANT_MIG_RATE: mig_rate[tenant_index] <= apb_pwdata[TOKEN_W-1:0];
        TENANT_MIG_DEPTH: mig_depth[tenant_index] <= apb_pwdata[TOKEN_W-1:0];
        default: ;
      endcase
    end
  end

  // Refill strobes, one cycle after every write of a bucket register, in
  // step with its new value
  logic [NUM_TENANTS-1:0] ingress_refill;
  logic [NUM_TENANTS-1:0] mig_refill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ingress_refill <= '0;
      mig_refill <= '0;
    end else begin
      ingress_refill <= '0;
      mig_refill <= '0;
      if (tenant_write) begin
        ingress_refill[tenant_index] <= (tenant_offset == TENANT_INGRESS_RATE)
            || (tenant_offset == TENANT_INGRESS_DEPTH);
        mig_refill[tenant_index] <= (tenant_offset == TENANT_MIG_RATE)
            || (tenant_offset == TENANT_MIG_DEPTH);
      end
    end
  end

  // Configuration limits
  akm_ctrl_limits u_limits (
      .clk(clk),
      .rst_n(rst_n),
      .mshr_min(mshr_min),
      .frame_min(frame_min),
      .frame_count(frame_count),
      .tenant(tenant_index),
      .value(apb_pwdata[FRAME_COUNT_W-1:0]),
      .write_mshr_min(tenant_space && (tenant_offset == TENANT_MSHR_MIN)),
      .write_mshr_max(tenant_space && (tenant_offset == TENANT_MSHR_MAX)),
      .write_frame_min(tenant_space && (tenant_offset == TENANT_FRAME_MIN)),
      .write_frame_count(apb_paddr == ADDR_FRAME_COUNT),
      .commit(write_strobe),
      .refused(limit_refused)
  );

  // A refused write is logged like a fault of one more source after the
  // sixteen, registered in the same way
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refusal_valid <= 1'b0;
    end else begin
      refusal_valid <= transfer_done && apb_pwrite && refused_q;
    end
  end

  always_ff @(posedge clk) begin
    refusal.kind <= FLT_CFG_REFUSED;
    refusal.source <= '0;
    refusal.tenant <= tenant_space ? tenant_index : '0;
    refusal.line <= LINE_ADDR_W'(apb_paddr);
  end

  // Counters
  logic [APB_DATA_W-1:0] hits_value;
  logic [APB_DATA_W-1:0] misses_value;

  akm_ctrl_counters u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .hit(bank_hit),
      .miss(bank_miss),
      .tenant(bank_tenant),
      .write_valid(tenant_write
                   && (tenant_offset == TENANT_HITS || tenant_offset == TENANT_MISSES)),
      .write_miss(tenant_offset == TENANT_MISSES),
      .write_tenant(tenant_index),
      .write_value(apb_pwdata),
      .read_tenant(tenant_index),
      .hits_value(hits_value),
      .misses_value(misses_value)
  );

  // Tiering counters
  logic [NUM_COUNTERS-1:0] tier_write;
  logic [  APB_DATA_W-1:0] promotions_value;
  logic [  APB_DATA_W-1:0] demotions_value;
  logic [  APB_DATA_W-1:0] dropped_value;
  logic [  APB_DATA_W-1:0] untracked_value;

  always_comb begin
    tier_write = '0;
    tier_write[COUNTER_DROPPED] = write_strobe && (apb_paddr == ADDR_DROPPED_CANDIDATES);
    tier_write[COUNTER_UNTRACKED] = write_strobe && (apb_paddr == ADDR_UNTRACKED);
    tier_write[PROMOTIONS_FIRST+int'(tenant_index)] = tenant_write
        && (tenant_offset == TENANT_PROMOTIONS);
    tier_write[DEMOTIONS_FIRST+int'(tenant_index)] = tenant_write
        && (tenant_offset == TENANT_DEMOTIONS);
  end

  akm_ctrl_tier_counters u_tier_counters (
      .clk(clk),
      .rst_n(rst_n),
      .tier(tier),
      .write_valid(tier_write),
      .write_value(apb_pwdata),
      .read_tenant(tenant_index),
      .promotions_value(promotions_value),
      .demotions_value(demotions_value),
      .dropped_value(dropped_value),
      .untracked_value(untracked_value)
  );

  // Allocator status, registered to keep the read path short
  logic [FRAME_COUNT_W-1:0] free_frames_q;
  logic rebuild_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_frames_q  <= '0;
      rebuild_done_q <= 1'b0;
    end else begin
      free_frames_q  <= tier.free_frames;
      rebuild_done_q <= tier.rebuild_done;
    end
  end

  // Fault queue
  logic fault_pop;
  logic fault_head_valid;
  akm_fault_t fault_head;
  logic fault_head_refusal;
  logic [FAULT_COUNT_W-1:0] fault_count;
  logic fault_overflow;
  logic [QUEUE_INPUTS-1:0] queue_valid;
  logic [QUEUE_INPUTS-1:0][QUEUE_WIDTH-1:0] queue_report;

  assign fault_pop = write_strobe && (apb_paddr == ADDR_FAULT_POP) && fault_head_valid;

  logic queue_overflow;

  // Entries carry a flag that marks control's own refusals, which read as
  // source 16
  for (genvar i = 0; i < NUM_FAULT_SOURCES; i++) begin : g_queue_input
    assign queue_valid[i]  = fault_valid[i];
    assign queue_report[i] = {1'b0, fault_in[i]};
  end
  assign queue_valid[NUM_FAULT_SOURCES]  = refusal_valid;
  assign queue_report[NUM_FAULT_SOURCES] = {1'b1, refusal};

  akm_fault_queue #(
      .WIDTH(QUEUE_WIDTH),
      .INPUTS(QUEUE_INPUTS),
      .DEPTH(FAULT_DEPTH),
      .POP_FREES_NOW(1'b0)
  ) u_faults (
      .clk(clk),
      .rst_n(rst_n),
      .report_valid(queue_valid),
      .report(queue_report),
      .pop(fault_pop),
      .head_valid(fault_head_valid),
      .head({fault_head_refusal, fault_head}),
      .count(fault_count),
      .overflow(queue_overflow)
  );

  assign fault_overflow = queue_overflow || (fault_marker != '0);

  // Probe engine for flushes and flip drains
  logic flush_start;
  logic flush_busy;
  logic flush_done;
  logic drain_ready;
  logic [LINE_ADDR_W-1:0] flush_range_lo;
  logic [LINE_ADDR_W-1:0] flush_range_hi;

  assign flush_start = write_strobe && (apb_paddr == ADDR_FLUSH_CMD) && apb_pwdata[0];

  akm_ctrl_flush u_flush (
      .clk(clk),
      .rst_n(rst_n),
      .start(flush_start),
      .invalidate(apb_pwdata[1]),
      .first_line(flush_lo),
      .last_line(flush_hi),
      .busy(flush_busy),
      .done(flush_done),
      .range_lo(flush_range_lo),
      .range_hi(flush_range_hi),
      .drain_valid(flip.drain_valid),
      .drain_ready(drain_ready),
      .drain_page(flip.drain_page),
      .drain_to_device(flip.drain_to_device),
      .drain_done(flip.drain_done),
      .probe_valid(probe_valid),
      .probe_ready(probe_ready),
      .probe_req(probe_req),
      .probe_done(bank_probe_done)
  );

  assign flip.drain_ready = drain_ready && rst_n;

  // Interrupt status, where a new event wins over a clear in the same cycle
  logic flush_done_q;
  logic overflow_q;
  logic [INT_BITS-1:0] int_status;
  logic status_clear;

  assign status_clear = write_strobe && (apb_paddr == ADDR_INT_STATUS);
  always_comb begin
    int_status[INT_FAULT] = fault_head_valid;
    int_status[INT_FLUSH_DONE] = flush_done_q;
    int_status[INT_OVERFLOW] = overflow_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_done_q <= 1'b0;
      overflow_q <= 1'b0;
      irq <= 1'b0;
    end else begin
      if (flush_done) begin
        flush_done_q <= 1'b1;
      end else if (status_clear && apb_pwdata[INT_FLUSH_DONE]) begin
        flush_done_q <= 1'b0;
      end
      if (fault_overflow) begin
        overflow_q <= 1'b1;
      end else if (status_clear && apb_pwdata[INT_OVERFLOW]) begin
        overflow_q <= 1'b0;
      end
      irq <= (int_status & int_enable) != '0;
    end
  end

  // Read data
  always_comb begin
    read_data = '0;
    if (tenant_space) begin
      case (tenant_offset)
        TENANT_WAY_MASK: read_data = APB_DATA_W'(way_mask[tenant_index]);
        TENANT_MSHR_MIN: read_data = APB_DATA_W'(mshr_min[tenant_index]);
        TENANT_MSHR_MAX: read_data = APB_DATA_W'(mshr_max[tenant_index]);
        TENANT_HITS: read_data = hits_value;
        TENANT_MISSES: read_data = misses_value;
        TENANT_PROMOTIONS: read_data = promotions_value;
        TENANT_DEMOTIONS: read_data = demotions_value;
        TENANT_HOT_THRESHOLD: read_data = APB_DATA_W'(hot_threshold[tenant_index]);
        TENANT_HOT_QUOTA: read_data = APB_DATA_W'(hot_quota[tenant_index]);
        TENANT_FRAME_QUOTA: read_data = APB_DATA_W'(frame_quota[tenant_index]);
        TENANT_FRAME_MIN: read_data = APB_DATA_W'(frame_min[tenant_index]);
        TENANT_INGRESS_RATE: read_data = APB_DATA_W'(ingress_rate[tenant_index]);
        TENANT_INGRESS_DEPTH: read_data = APB_DATA_W'(ingress_depth[tenant_index]);
        TENANT_MIG_RATE: read_data = APB_DATA_W'(mig_rate[tenant_index]);
        TENANT_MIG_DEPTH: read_data = APB_DATA_W'(mig_depth[tenant_index]);
        default: read_data = '0;
      endcase
    end else begin
      case (apb_paddr)
        ADDR_ID: read_data = ID_VALUE;
        ADDR_STATUS: begin
          read_data[0] = init_done_q;
          read_data[NUM_HOST_PORTS:1] = host_ready_seen;
          read_data[3] = traffic_enable_q;
          read_data[4] = flush_busy;
        end
        ADDR_REMAP_BASE: read_data = APB_DATA_W'(remap_base);
        ADDR_FRAME_TABLE_BASE: read_data = APB_DATA_W'(frame_table_base);
        ADDR_BITMAP_BASE: read_data = APB_DATA_W'(bitmap_base);
        ADDR_FRAME_FIRST: read_data = APB_DATA_W'(frame_first);
        ADDR_FRAME_COUNT: read_data = APB_DATA_W'(frame_count);
        ADDR_INT_STATUS: read_data = APB_DATA_W'(int_status);
        ADDR_INT_ENABLE: read_data = APB_DATA_W'(int_enable);
        ADDR_FAULT_COUNT: read_data = APB_DATA_W'(fault_count);
        ADDR_FAULT_INFO: begin
          if (fault_head_valid) begin
            read_data[31] = 1'b1;
            read_data[19:16] = fault_head.tenant;
            read_data[12] = fault_head_refusal;
            read_data[11:8] = fault_head.source;
            read_data[3:0] = fault_head.kind;
          end
        end
        ADDR_FAULT_LINE: read_data = fault_head_valid ? fault_head.line : '0;
        ADDR_FLUSH_LO: read_data = flush_lo;
        ADDR_FLUSH_HI: read_data = flush_hi;
        ADDR_FLIP_PAGE: read_data = APB_DATA_W'(flip_page);
        ADDR_FLIP_STATUS: begin
          read_data[FLIP_BUSY]  = flip_busy;
          read_data[FLIP_DONE]  = flip_done;
          read_data[FLIP_ERROR] = flip_error;
        end
        ADDR_TIER_CTRL: read_data = APB_DATA_W'(tier_ctrl);
        ADDR_EPOCH_CYCLES: read_data = APB_DATA_W'(epoch_cycles);
        ADDR_FREE_WATERMARK: read_data = APB_DATA_W'(free_watermark);
        ADDR_ALLOC_STATUS: begin
          read_data[FRAME_COUNT_W-1:0] = free_frames_q;
          read_data[31] = rebuild_done_q;
        end
        ADDR_DROPPED_CANDIDATES: read_data = dropped_value;
        ADDR_UNTRACKED: read_data = untracked_value;
        default: read_data = '0;
      endcase
    end
  end

  // Configuration out; a way mask of zero means every way
  always_comb begin
    cfg.cfg.traffic_enable = traffic_enable_q;
    cfg.cfg.remap_base = remap_base;
    cfg.cfg.frame_table_base = frame_table_base;
    cfg.cfg.bitmap_base = bitmap_base;
    cfg.cfg.frame_first = frame_first;
    cfg.cfg.frame_count = frame_count;
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      cfg.cfg.way_mask[t] = (way_mask[t] == '0) ? '1 : way_mask[t];
    end
    cfg.cfg.mshr_min = mshr_min;
    cfg.cfg.mshr_max = mshr_max;
    cfg.cfg.flush_lo = flush_range_lo;
    cfg.cfg.flush_hi = flush_range_hi;
    cfg.cfg.promote_enable = tier_ctrl[0];
    cfg.cfg.demote_enable = tier_ctrl[1];
    cfg.cfg.epoch_cycles = epoch_cycles;
    cfg.cfg.free_watermark = free_watermark;
    cfg.cfg.hot_threshold = hot_threshold;
    cfg.cfg.hot_quota = hot_quota;
    cfg.cfg.frame_quota = frame_quota;
    cfg.cfg.frame_min = frame_min;
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      cfg.cfg.ingress_rate[t].rate = ingress_rate[t];
      cfg.cfg.ingress_rate[t].refill = ingress_refill[t];
      cfg.cfg.mig_rate[t].rate = mig_rate[t];
      cfg.cfg.mig_rate[t].refill = mig_refill[t];
    end
    cfg.cfg.ingress_depth = ingress_depth;
    cfg.cfg.mig_depth = mig_depth;
  end

endmodule
