// Register map and counter numbering of control

package akm_ctrl_pkg;
  import akm_pkg::*;

  // Global registers
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_REMAP_BASE = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_FRAME_TABLE_BASE = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_BITMAP_BASE = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ADDR_FRAME_FIRST = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FRAME_COUNT = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_INT_STATUS = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] ADDR_INT_ENABLE = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_COUNT = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_INFO = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_LINE = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_POP = 16'h004C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH_LO = 16'h0060;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH_HI = 16'h0064;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH_CMD = 16'h0068;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLIP_PAGE = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLIP_CMD = 16'h0084;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLIP_STATUS = 16'h0088;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIER_CTRL = 16'h00A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_EPOCH_CYCLES = 16'h00A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_FREE_WATERMARK = 16'h00A8;
  localparam logic [APB_ADDR_W-1:0] ADDR_ALLOC_STATUS = 16'h00AC;
  localparam logic [APB_ADDR_W-1:0] ADDR_DROPPED_CANDIDATES = 16'h00B0;
  localparam logic [APB_ADDR_W-1:0] ADDR_UNTRACKED = 16'h00B4;

  // Per-tenant registers at 0x1000 + 0x40 * tenant
  localparam logic [3:0] TENANT_PAGE = 4'h1;
  localparam logic [5:0] TENANT_WAY_MASK = 6'h00;
  localparam logic [5:0] TENANT_MSHR_MIN = 6'h04;
  localparam logic [5:0] TENANT_MSHR_MAX = 6'h08;
  localparam logic [5:0] TENANT_HITS = 6'h10;
  localparam logic [5:0] TENANT_MISSES = 6'h14;
  localparam logic [5:0] TENANT_PROMOTIONS = 6'h18;
  localparam logic [5:0] TENANT_DEMOTIONS = 6'h1C;
  localparam logic [5:0] TENANT_HOT_THRESHOLD = 6'h20;
  localparam logic [5:0] TENANT_HOT_QUOTA = 6'h24;
  localparam logic [5:0] TENANT_FRAME_QUOTA = 6'h28;
  localparam logic [5:0] TENANT_FRAME_MIN = 6'h2C;
  localparam logic [5:0] TENANT_INGRESS_RATE = 6'h30;
  localparam logic [5:0] TENANT_INGRESS_DEPTH = 6'h34;
  localparam logic [5:0] TENANT_MIG_RATE = 6'h38;
  localparam logic [5:0] TENANT_MIG_DEPTH = 6'h3C;

  // Tiering counters: promotions and demotions per tenant, then the two
  // global ones
  localparam int unsigned PROMOTIONS_FIRST = 0;
  localparam int unsigned DEMOTIONS_FIRST = NUM_TENANTS;
  localparam int unsigned COUNTER_DROPPED = 2 * NUM_TENANTS;
  localparam int unsigned COUNTER_UNTRACKED = 2 * NUM_TENANTS + 1;
  localparam int unsigned NUM_COUNTERS = 2 * NUM_TENANTS + 2;

endpackage
