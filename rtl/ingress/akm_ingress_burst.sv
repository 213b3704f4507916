// Beat address sequencer for one AXI4 burst.
// A burst is loaded from the address queue and then steps one beat per
// advance, following the FIXED, INCR and WRAP rules for its size. Only the
// page offset changes between beats because a burst never crosses 4 KiB.
module akm_ingress_burst
  import akm_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   load,
    input  logic [   AXI_ID_W-1:0] load_id,
    input  logic [ AXI_ADDR_W-1:0] load_addr,
    input  logic [  AXI_LEN_W-1:0] load_len,
    input  logic [            2:0] load_size,
    input  logic [            1:0] load_burst,
    input  logic [ AXI_USER_W-1:0] load_user,
    input  logic                   advance,
    output logic                   active,
    output logic                   free,
    output logic [   AXI_ID_W-1:0] id,
    output logic [   TENANT_W-1:0] tenant,
    output logic                   decerr,
    output logic [LINE_ADDR_W-1:0] line,
    output logic [     STRB_W-1:0] lanes,
    output logic                   last
);

  localparam int unsigned OFFSET_W = PAGE_OFFSET_W;
  localparam logic [2:0] MAX_SIZE = 3'(LINE_OFFSET_W);

  logic [PAGE_W-1:0] page;
  logic [OFFSET_W-1:0] offset;
  logic [OFFSET_W-1:0] wrap_mask;
  logic [AXI_LEN_W-1:0] beats_left;
  logic [2:0] size;
  logic [1:0] burst;

  logic [2:0] load_size_clamped;
  logic [OFFSET_W-1:0] load_wrap_bytes;
  logic [OFFSET_W-1:0] size_bytes;
  logic [OFFSET_W-1:0] offset_aligned;
  logic [OFFSET_W-1:0] offset_step;
  logic [OFFSET_W-1:0] offset_next;
  logic [LINE_OFFSET_W-1:0] size_mask;

  assign free = !active || (advance && last);
  assign last = (beats_left == '0);
  assign line = {page, offset[OFFSET_W-1:LINE_OFFSET_W]};

  // Next beat offset
  assign size_bytes = OFFSET_W'(1) << size;
  assign offset_aligned = offset & ~(size_bytes - 1'b1);
  assign offset_step = offset_aligned + size_bytes;

  always_comb begin
    case (burst)
      AXI_BURST_FIXED: offset_next = offset;
      AXI_BURST_WRAP: offset_next = (offset & ~wrap_mask) | (offset_step & wrap_mask);
      default: offset_next = offset_step;
    endcase
  end

  // Byte lanes of the current beat
  assign size_mask = size_bytes[LINE_OFFSET_W-1:0] - 1'b1;

  always_comb begin
    for (int unsigned i = 0; i < STRB_W; i++) begin
      lanes[i] = (LINE_OFFSET_W'(i) >= offset[LINE_OFFSET_W-1:0])
          && (((LINE_OFFSET_W'(i) ^ offset[LINE_OFFSET_W-1:0]) & ~size_mask) == '0);
    end
  end

  // Sizes above the bus width are illegal, so they are clamped to one line
  assign load_size_clamped = (load_size > MAX_SIZE) ? MAX_SIZE : load_size;
  assign load_wrap_bytes   = OFFSET_W'((AXI_LEN_W + 1)'(load_len) + 1'b1) << load_size_clamped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (load) begin
      active <= 1'b1;
    end else if (advance && last) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      id <= load_id;
      tenant <= load_user;
      decerr <= (load_addr[AXI_ADDR_W-1:FLAT_ADDR_W] != '0);
      page <= load_addr[FLAT_ADDR_W-1:PAGE_OFFSET_W];
      offset <= load_addr[OFFSET_W-1:0];
      beats_left <= load_len;
      size <= load_size_clamped;
      burst <= load_burst;
      wrap_mask <= load_wrap_bytes - 1'b1;
    end else if (advance) begin
      offset <= offset_next;
      beats_left <= beats_left - 1'b1;
    end
  end

endmodule
