// Shared sizes, encodings and hash functions of the block

package akm_pkg;

  // Configuration
`ifdef AKM_CFG_REDUCED
  // Layout build: small arrays, same logic
  localparam int unsigned BANK_SETS = 64;
  localparam int unsigned SF_SETS = 64;
  localparam int unsigned REMAP_SETS_PER_SUB = 8;
  localparam int unsigned HOT_SETS_PER_SUB = 32;
`else
  localparam int unsigned BANK_SETS = 1024;
  localparam int unsigned SF_SETS = 1024;
  localparam int unsigned REMAP_SETS_PER_SUB = 128;
  localparam int unsigned HOT_SETS_PER_SUB = 512;
`endif

  // Address map
  localparam int unsigned FLAT_ADDR_W = 38;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = FLAT_ADDR_W - LINE_OFFSET_W;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned PAGE_W = FLAT_ADDR_W - PAGE_OFFSET_W;
  localparam int unsigned LINES_PER_PAGE = 64;
  localparam int unsigned LINE_IN_PAGE_W = 6;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned LINE_BYTES = 64;

  // Tenants and sources
  localparam int unsigned NUM_TENANTS = 16;
  localparam int unsigned TENANT_W = 4;
  localparam int unsigned NUM_DEV_PORTS = 4;
  localparam int unsigned DEV_PORT_W = 2;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned NUM_HOST_PORTS = 2;
  localparam int unsigned HOST_PORT_W = 1;

  // Device AXI4 slave ports
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_USER_W = TENANT_W;
  localparam int unsigned AXI_LEN_W = 8;

  localparam logic [1:0] AXI_BURST_FIXED = 2'd0;
  localparam logic [1:0] AXI_BURST_INCR = 2'd1;
  localparam logic [1:0] AXI_BURST_WRAP = 2'd2;

  localparam logic [1:0] AXI_RESP_OKAY = 2'd0;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'd1;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'd2;
  localparam logic [1:0] AXI_RESP_DECERR = 2'd3;

  // Cache bank geometry
  localparam int unsigned BANK_WAYS = 16;
  localparam int unsigned BANK_WAY_W = 4;
  localparam int unsigned BANK_SET_W = $clog2(BANK_SETS);
  localparam int unsigned BANK_TAG_W = LINE_ADDR_W - BANK_W - BANK_SET_W;
  localparam int unsigned DATA_SUBBANKS = 4;

  // Miss tracking
  localparam int unsigned MSHRS = 128;
  localparam int unsigned MSHR_W = 7;
  localparam int unsigned MSHR_COUNT_W = 8;
  localparam int unsigned WBB_ENTRIES = 32;
  localparam int unsigned WBB_W = 5;

  // Snoop filter slice, one per bank
  localparam int unsigned SF_WAYS = 16;
  localparam int unsigned SF_SET_W = $clog2(SF_SETS);
  localparam int unsigned SF_TAG_W = LINE_ADDR_W - BANK_W - SF_SET_W;

  // Device ingress
  localparam int unsigned ROB_SLOTS = 32;
  localparam int unsigned ROB_SLOT_W = 5;
  localparam int unsigned WR_SLOTS = 32;
  localparam int unsigned WR_SLOT_W = 5;
  localparam int unsigned REQ_TAG_W = 6;

  // Request crossbar
  localparam int unsigned XBAR_QUEUE_DEPTH = 4;
  localparam int unsigned NUM_BANK_SOURCES = NUM_DEV_PORTS + 2;
  localparam int unsigned SRC_W = 3;
  localparam logic [SRC_W-1:0] SRC_HOST = 3'd4;
  localparam logic [SRC_W-1:0] SRC_PROBE = 3'd5;

  // Host link
  localparam int unsigned HOST_REQ_CREDITS = 16;
  localparam int unsigned HOST_WDATA_CREDITS = 16;
  localparam int unsigned HOST_CREDIT_W = 6;

  // Memory side
  localparam int unsigned NUM_HBM_PORTS = 4;
  localparam int unsigned NUM_DDR_PORTS = 2;
  localparam int unsigned NUM_MEM_PORTS = NUM_HBM_PORTS + NUM_DDR_PORTS;
  localparam int unsigned MEM_PORT_W = 3;
  localparam int unsigned MEM_ADDR_W = 38;
  localparam int unsigned MEM_ID_W = 8;
  localparam int unsigned MEM_TAG_W = 9;
  localparam int unsigned LANE_TAG_W = 8;
  localparam int unsigned FRAME_W = 22;
  localparam int unsigned HBM_FRAMES = 1 << FRAME_W;
  localparam int unsigned HBM_ADDR_W = FRAME_W + PAGE_OFFSET_W;

  // Memory port sources
  localparam int unsigned NUM_MEM_SOURCES = 7;
  localparam int unsigned MEM_SRC_W = 3;
  localparam logic [MEM_SRC_W-1:0] MSRC_WALKER = 3'd4;
  localparam logic [MEM_SRC_W-1:0] MSRC_MIGRATION = 3'd5;
  localparam logic [MEM_SRC_W-1:0] MSRC_FRAME_ALLOC = 3'd6;

  // Remap cache
  localparam int unsigned REMAP_WAYS = 8;
  localparam int unsigned REMAP_SUBBANKS = 4;
  localparam int unsigned REMAP_SUB_W = 2;
  localparam int unsigned REMAP_SET_W = $clog2(REMAP_SETS_PER_SUB);
  localparam int unsigned TLB_ENTRIES = 16;
  localparam int unsigned REMAP_TAG_W = 4;
  localparam int unsigned ENTRIES_PER_TABLE_LINE = 16;

  // Hotness table and candidates
  localparam int unsigned HOT_WAYS = 8;
  localparam int unsigned HOT_SUBTABLES = 4;
  localparam int unsigned HOT_SUB_W = 2;
  localparam int unsigned HOT_SET_W = $clog2(HOT_SETS_PER_SUB);
  localparam int unsigned HOT_ENTRIES = HOT_WAYS * HOT_SUBTABLES * HOT_SETS_PER_SUB;
  localparam int unsigned HOT_COUNT_W = 8;
  localparam int unsigned HOT_QUOTA_W = 15;
  localparam int unsigned CANDIDATE_DEPTH = 64;
  localparam int unsigned CANDIDATES_PER_TENANT = 4;

  // Page operations
  localparam int unsigned MIG_SLOTS = 9;
  localparam int unsigned MIG_SLOT_W = 4;
  localparam int unsigned MIG_COPY_BUFFERS = 16;
  localparam int unsigned MIG_DEMOTE_SLOT = 7;
  localparam int unsigned MIG_FLIP_SLOT = 8;
  localparam int unsigned TOKEN_W = 16;
  localparam int unsigned EPOCH_W = 24;

  // Frame allocator
  localparam int unsigned FRAME_COUNT_W = FRAME_W + 1;
  localparam int unsigned FRAME_PREFETCH_DEPTH = 8;

  // APB
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // Faults
  localparam int unsigned FAULT_DEPTH = 16;
  localparam int unsigned FAULT_SRC_W = 4;

  // Line request operations
  typedef enum logic [3:0] {
    OP_DEV_RD = 4'd0,
    OP_DEV_WR = 4'd1,
    OP_H_RDSHARED = 4'd2,
    OP_H_RDOWN = 4'd3,
    OP_H_WRLINE = 4'd4,
    OP_H_DIRTYEVICT = 4'd5,
    OP_H_CLEANEVICT = 4'd6,
    OP_PRB_FLUSH_LINE = 4'd7,
    OP_PRB_INV_LINE = 4'd8,
    OP_PRB_FLUSH_WAY = 4'd9,
    OP_PRB_INV_WAY = 4'd10,
    OP_PRB_FLIP_HOST = 4'd11,
    OP_PRB_FLIP_DEV = 4'd12
  } akm_op_e;

  // One line access on its way into a bank
  typedef struct packed {
    akm_op_e op;
    logic [SRC_W-1:0] src;
    logic [LINE_ADDR_W-1:0] line;
    logic [TENANT_W-1:0] tenant;
    logic [REQ_TAG_W-1:0] tag;
    logic [STRB_W-1:0] be;
    logic [DATA_W-1:0] data;
  } akm_line_req_t;

  // Bank returns to a device port
  typedef struct packed {
    logic [REQ_TAG_W-1:0] tag;
    logic err;
    logic [DATA_W-1:0] data;
  } akm_rd_rsp_t;

  typedef struct packed {
    logic [REQ_TAG_W-1:0] tag;
    logic err;
  } akm_wr_rsp_t;

  // Host link messages
  typedef enum logic [2:0] {
    HREQ_RDSHARED = 3'd0,
    HREQ_RDOWN = 3'd1,
    HREQ_WRLINE = 3'd2,
    HREQ_DIRTYEVICT = 3'd3,
    HREQ_CLEANEVICT = 3'd4
  } akm_hreq_e;

  typedef enum logic [1:0] {
    HRSP_RSPI = 2'd0,
    HRSP_RSPS = 2'd1,
    HRSP_GOACK = 2'd2
  } akm_hrsp_e;

  typedef enum logic [0:0] {
    HDAT_WRITE = 1'b0,
    HDAT_SNOOP = 1'b1
  } akm_hdat_e;

  typedef enum logic [1:0] {
    DRSP_GO_S = 2'd0,
    DRSP_GO_E = 2'd1,
    DRSP_CMP = 2'd2,
    DRSP_GO_ERR = 2'd3
  } akm_drsp_e;

  typedef enum logic [0:0] {
    DSNP_INV = 1'b0,
    DSNP_DATA = 1'b1
  } akm_dsnp_e;

  typedef struct packed {
    akm_hreq_e opcode;
    logic [LINE_ADDR_W-1:0] line;
    logic [TENANT_W-1:0] tenant;
  } akm_h2d_req_t;

  typedef struct packed {
    akm_hrsp_e opcode;
    logic dirty;
    logic [LINE_ADDR_W-1:0] line;
  } akm_h2d_rsp_t;

  typedef struct packed {
    akm_hdat_e kind;
    logic [LINE_ADDR_W-1:0] line;
    logic [STRB_W-1:0] be;
    logic [DATA_W-1:0] data;
  } akm_h2d_dat_t;

  typedef struct packed {
    akm_drsp_e opcode;
    logic [LINE_ADDR_W-1:0] line;
  } akm_d2h_rsp_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [DATA_W-1:0] data;
  } akm_d2h_dat_t;

  typedef struct packed {
    akm_dsnp_e opcode;
    logic [LINE_ADDR_W-1:0] line;
  } akm_d2h_snp_t;

  // Bank and host agent
  typedef struct packed {
    akm_drsp_e opcode;
    logic [LINE_ADDR_W-1:0] line;
    logic [DATA_W-1:0] data;
  } akm_host_grant_t;

  typedef struct packed {
    logic state_shared;
    logic dirty;
    logic [LINE_ADDR_W-1:0] line;
    logic [DATA_W-1:0] data;
  } akm_snoop_done_t;

  // Bank and lane
  // A bias_only read is translated and answered with its page's bias, and
  // never reaches memory
  typedef struct packed {
    logic write;
    logic bias_only;
    logic [LINE_ADDR_W-1:0] line;
    logic [TENANT_W-1:0] tenant;
    logic [LANE_TAG_W-1:0] tag;
    logic [DATA_W-1:0] data;
  } akm_lane_req_t;

  typedef struct packed {
    logic write;
    logic [LANE_TAG_W-1:0] tag;
    logic err;
    logic bias_dev;
    logic [DATA_W-1:0] data;
  } akm_lane_rsp_t;

  // Memory port sources
  typedef struct packed {
    logic [MEM_PORT_W-1:0] port;
    logic write;
    logic [MEM_ADDR_W-1:0] addr;
    logic [MEM_TAG_W-1:0] tag;
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } akm_mem_req_t;

  typedef struct packed {
    logic write;
    logic [MEM_TAG_W-1:0] tag;
    logic [1:0] resp;
    logic [DATA_W-1:0] data;
  } akm_mem_rsp_t;

  // Remap table entry, one per page
  typedef struct packed {
    logic [3:0] reserved;
    logic [TENANT_W-1:0] tenant;
    logic bias_dev;
    logic in_hbm;
    logic [FRAME_W-1:0] frame;
  } akm_remap_entry_t;

  // Frame table entry, one per HBM frame
  typedef struct packed {
    logic valid;
    logic reserved;
    logic [TENANT_W-1:0] tenant;
    logic [PAGE_W-1:0] page;
  } akm_frame_entry_t;

  // Remap lookups from the lanes
  typedef struct packed {
    logic [PAGE_W-1:0] page;
    logic [REMAP_TAG_W-1:0] tag;
  } akm_remap_req_t;

  typedef struct packed {
    logic [REMAP_TAG_W-1:0] tag;
    logic err;
    akm_remap_entry_t entry;
  } akm_remap_rsp_t;

  // Faults
  typedef enum logic [3:0] {
    FLT_NONE = 4'd0,
    FLT_DECERR = 4'd1,
    FLT_FILL_ERR = 4'd2,
    FLT_WB_ERR = 4'd3,
    FLT_WALK_ERR = 4'd4,
    FLT_BAD_FRAME = 4'd5,
    FLT_HOST_UNEXPECTED = 4'd6,
    FLT_COPY_ERR = 4'd7,
    FLT_HOST_BIAS = 4'd8,
    FLT_FRAME_ERR = 4'd9,
    FLT_FLIP_ERR = 4'd10,
    FLT_CFG_REFUSED = 4'd11
  } akm_fault_e;

  localparam logic [FAULT_SRC_W-1:0] FSRC_INGRESS0 = 4'd0;
  localparam logic [FAULT_SRC_W-1:0] FSRC_BANK0 = 4'd4;
  localparam logic [FAULT_SRC_W-1:0] FSRC_HOST = 4'd8;
  localparam logic [FAULT_SRC_W-1:0] FSRC_LANE0 = 4'd9;
  localparam logic [FAULT_SRC_W-1:0] FSRC_REMAP = 4'd13;
  localparam logic [FAULT_SRC_W-1:0] FSRC_MIG = 4'd14;
  localparam logic [FAULT_SRC_W-1:0] FSRC_FRAME = 4'd15;
  localparam int unsigned NUM_FAULT_SOURCES = 16;

  typedef struct packed {
    akm_fault_e kind;
    logic [FAULT_SRC_W-1:0] source;
    logic [TENANT_W-1:0] tenant;
    logic [LINE_ADDR_W-1:0] line;
  } akm_fault_t;

  // A bucket's rate travels with a strobe that control raises for one cycle
  // after every write of the bucket's rate or depth register
  typedef struct packed {
    logic refill;
    logic [TOKEN_W-1:0] rate;
  } akm_bucket_rate_t;

  // Configuration from control
  typedef struct packed {
    logic traffic_enable;
    logic [FRAME_W-1:0] remap_base;
    logic [FRAME_W-1:0] frame_table_base;
    logic [FRAME_W-1:0] bitmap_base;
    logic [FRAME_W-1:0] frame_first;
    logic [FRAME_W:0] frame_count;
    logic [NUM_TENANTS-1:0][BANK_WAYS-1:0] way_mask;
    logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] mshr_min;
    logic [NUM_TENANTS-1:0][MSHR_COUNT_W-1:0] mshr_max;
    logic [LINE_ADDR_W-1:0] flush_lo;
    logic [LINE_ADDR_W-1:0] flush_hi;
    logic promote_enable;
    logic demote_enable;
    logic [EPOCH_W-1:0] epoch_cycles;
    logic [FRAME_COUNT_W-1:0] free_watermark;
    logic [NUM_TENANTS-1:0][HOT_COUNT_W-1:0] hot_threshold;
    logic [NUM_TENANTS-1:0][HOT_QUOTA_W-1:0] hot_quota;
    logic [NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] frame_quota;
    logic [NUM_TENANTS-1:0][FRAME_COUNT_W-1:0] frame_min;
    akm_bucket_rate_t [NUM_TENANTS-1:0] ingress_rate;
    logic [NUM_TENANTS-1:0][TOKEN_W-1:0] ingress_depth;
    akm_bucket_rate_t [NUM_TENANTS-1:0] mig_rate;
    logic [NUM_TENANTS-1:0][TOKEN_W-1:0] mig_depth;
  } akm_cfg_t;

  // Reset values of the region registers: remap table at frame 0,
  // frame table and accessed bitmap above it, usable frames after that
  localparam logic [FRAME_W-1:0] RESET_REMAP_BASE = 22'd0;
  localparam logic [FRAME_W-1:0] RESET_FRAME_TABLE_BASE = 22'd65536;
  localparam logic [FRAME_W-1:0] RESET_BITMAP_BASE = 22'd69632;
  localparam logic [FRAME_W-1:0] RESET_FRAME_FIRST = 22'd69760;
  localparam logic [FRAME_W:0] RESET_FRAME_COUNT = 23'd4124544;
  localparam logic [EPOCH_W-1:0] RESET_EPOCH_CYCLES = 24'd65536;
  localparam logic [FRAME_COUNT_W-1:0] RESET_FREE_WATERMARK = 23'd16;
  localparam logic [HOT_COUNT_W-1:0] RESET_HOT_THRESHOLD = 8'd64;
  localparam logic [HOT_QUOTA_W-1:0] RESET_HOT_QUOTA = 15'd1024;

  // Hashes
  function automatic logic [BANK_W-1:0] bank_of(input logic [LINE_ADDR_W-1:0] line);
    return line[1:0] ^ line[7:6] ^ line[13:12];
  endfunction

  function automatic logic [BANK_SET_W-1:0] bank_set_of(input logic [LINE_ADDR_W-1:0] line);
    return line[BANK_SET_W+1:2];
  endfunction

  function automatic logic [BANK_TAG_W-1:0] bank_tag_of(input logic [LINE_ADDR_W-1:0] line);
    return line[LINE_ADDR_W-1:BANK_SET_W+2];
  endfunction

  // Inverse of the three above
  function automatic logic [LINE_ADDR_W-1:0] line_of(input logic [BANK_W-1:0] bank,
                                                     input logic [BANK_SET_W-1:0] set,
                                                     input logic [BANK_TAG_W-1:0] tag);
    logic [LINE_ADDR_W-1:0] line;
    line = {tag, set, 2'b00};
    line[1:0] = bank ^ line[7:6] ^ line[13:12];
    return line;
  endfunction

  function automatic logic [HOST_PORT_W-1:0] host_port_of(input logic [LINE_ADDR_W-1:0] line);
    return line[0] ^ line[2] ^ line[6];
  endfunction

  function automatic logic [PAGE_W-1:0] page_of(input logic [LINE_ADDR_W-1:0] line);
    return line[LINE_ADDR_W-1:LINE_IN_PAGE_W];
  endfunction

  function automatic logic [REMAP_SUB_W-1:0] remap_sub_of(input logic [PAGE_W-1:0] page);
    return page[1:0] ^ page[5:4];
  endfunction

  // Hotness sub-table and set of a page
  function automatic logic [HOT_SUB_W-1:0] hot_sub_of(input logic [PAGE_W-1:0] page);
    return page[1:0] ^ page[9:8];
  endfunction

  function automatic logic [HOT_SET_W-1:0] hot_set_of(input logic [PAGE_W-1:0] page);
    return page[HOT_SET_W+1:2];
  endfunction

  // HBM line address is {frame, line in page}
  function automatic logic [1:0] hbm_port_of(input logic [FRAME_W+LINE_IN_PAGE_W-1:0] hbm_line);
    return hbm_line[1:0] ^ hbm_line[7:6];
  endfunction

  function automatic logic [0:0] ddr_port_of(input logic [LINE_ADDR_W-1:0] line);
    return line[0] ^ line[6] ^ line[12];
  endfunction

endpackage
