// One device AXI4 slave port.
// AR and AW go through short queues into two burst sequencers that turn every
// beat into one line request. A read beat first reserves a slot in the reorder
// array of its line's bank and a write burst holds a write slot, so every
// bank return has a place to land. Reads and writes take turns at the single
// request register toward the crossbar.
module akm_ingress
  import akm_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,
    akm_cfg_if.unit cfg,

    // AXI4 slave
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awlock,
    input  logic [           3:0] s_axi_awcache,
    input  logic [           2:0] s_axi_awprot,
    input  logic [           3:0] s_axi_awqos,
    input  logic [AXI_USER_W-1:0] s_axi_awuser,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [    DATA_W-1:0] s_axi_wdata,
    input  logic [    STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [ AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    input  logic [           3:0] s_axi_arqos,
    input  logic [AXI_USER_W-1:0] s_axi_aruser,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [    DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    akm_line_req_if.src req,
    akm_dev_rsp_if.port rsp[NUM_BANKS],
    akm_fault_if.src fault
);

  localparam int unsigned CMD_DEPTH = 2;
  localparam logic [SRC_W-1:0] SOURCE = SRC_W'(PORT);
  localparam logic [FAULT_SRC_W-1:0] FAULT_SOURCE = FSRC_INGRESS0 + FAULT_SRC_W'(PORT);

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [AXI_USER_W-1:0] user;
  } axi_cmd_t;

  logic accept_enable;

  axi_cmd_t ar_cmd;
  axi_cmd_t aw_cmd;
  logic ar_push_ready;
  logic aw_push_ready;
  logic ar_pop_valid;
  logic aw_pop_valid;
  logic ar_pop;
  logic aw_pop;
  logic ar_decerr;
  logic aw_decerr;

  logic rd_active;
  logic rd_free;
  logic [AXI_ID_W-1:0] rd_id;
  logic [TENANT_W-1:0] rd_tenant;
  logic rd_decerr;
  logic [LINE_ADDR_W-1:0] rd_line;
  logic rd_last;
  logic [BANK_W-1:0] rd_bank;
  logic rd_slot_free;
  logic rd_want;
  logic rd_go;
  logic rd_beat;

  logic wr_active;
  logic wr_free;
  logic [AXI_ID_W-1:0] wr_id;
  logic [TENANT_W-1:0] wr_tenant;
  logic wr_decerr;
  logic [LINE_ADDR_W-1:0] wr_line;
  logic [STRB_W-1:0] wr_lanes;
  logic wr_last;
  logic [WR_SLOT_W-1:0] wr_slot;
  logic w_fire;
  logic wr_go;

  logic [NUM_BANKS-1:0] rob_free_any;
  logic [NUM_BANKS-1:0][ROB_SLOT_W-1:0] rob_free_slot;
  logic wslot_free_any;
  logic [WR_SLOT_W-1:0] wslot_free_slot;

  logic [NUM_BANKS-1:0] fill_valid;
  logic [NUM_BANKS-1:0][ROB_SLOT_W-1:0] fill_slot;
  logic [NUM_BANKS-1:0] fill_err;
  logic [NUM_BANKS-1:0][DATA_W-1:0] fill_data;
  logic [NUM_BANKS-1:0] ack_valid;
  logic [NUM_BANKS-1:0][WR_SLOT_W-1:0] ack_slot;
  logic [NUM_BANKS-1:0] ack_err;

  logic req_valid;
  akm_line_req_t req_data;
  logic req_load_ok;
  logic prefer_read;

  logic rd_fault_pending;
  logic wr_fault_pending;
  akm_fault_t rd_fault;
  akm_fault_t wr_fault;
  logic fault_turn_write;
  logic send_wr_fault;

  logic r_valid;
  logic b_valid;
  logic [$clog2(CMD_DEPTH+1)-1:0] ar_count;
  logic [$clog2(CMD_DEPTH+1)-1:0] aw_count;
  logic [STRB_W-1:0] rd_lanes;
  logic unused_fields;

  // Exclusive accesses are served as normal ones, and AxCACHE, AxPROT, AxQOS
  // and WLAST carry nothing the port acts on
  assign unused_fields = ^{s_axi_awlock, s_axi_awcache, s_axi_awprot, s_axi_awqos, s_axi_wlast,
                           s_axi_arlock, s_axi_arcache, s_axi_arprot, s_axi_arqos, ar_count,
                           aw_count, rd_lanes, wr_id, wr_last};

  // Nothing is accepted in reset or before control enables traffic
  assign accept_enable = rst_n && cfg.cfg.traffic_enable;

  // Bank returns
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rsp
    assign fill_valid[b] = rsp[b].rd_valid[PORT];
    assign fill_slot[b] = rsp[b].rd[PORT].tag[ROB_SLOT_W-1:0];
    assign fill_err[b] = rsp[b].rd[PORT].err;
    assign fill_data[b] = rsp[b].rd[PORT].data;
    assign ack_valid[b] = rsp[b].wr_valid[PORT];
    assign ack_slot[b] = rsp[b].wr[PORT].tag[WR_SLOT_W-1:0];
    assign ack_err[b] = rsp[b].wr[PORT].err;
  end

  // Address queues
  akm_fifo #(
      .WIDTH($bits(axi_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_ar_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(s_axi_arvalid && accept_enable),
      .push_ready(ar_push_ready),
      .push_data({
        s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_aruser
      }),
      .pop_valid(ar_pop_valid),
      .pop_ready(ar_pop),
      .pop_data(ar_cmd),
      .count(ar_count)
  );

  akm_fifo #(
      .WIDTH($bits(axi_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_aw_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(s_axi_awvalid && accept_enable),
      .push_ready(aw_push_ready),
      .push_data({
        s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awuser
      }),
      .pop_valid(aw_pop_valid),
      .pop_ready(aw_pop),
      .pop_data(aw_cmd),
      .count(aw_count)
  );

  assign s_axi_arready = accept_enable && ar_push_ready;
  assign s_axi_awready = accept_enable && aw_push_ready;

  // Burst start
  assign ar_decerr = (ar_cmd.addr[AXI_ADDR_W-1:FLAT_ADDR_W] != '0);
  assign aw_decerr = (aw_cmd.addr[AXI_ADDR_W-1:FLAT_ADDR_W] != '0);
  assign ar_pop = ar_pop_valid && rd_free && !(ar_decerr && rd_fault_pending);
  assign aw_pop = aw_pop_valid && wr_free && wslot_free_any && !(aw_decerr && wr_fault_pending);

  akm_ingress_burst u_rd_burst (
      .clk(clk),
      .rst_n(rst_n),
      .load(ar_pop),
      .load_id(ar_cmd.id),
      .load_addr(ar_cmd.addr),
      .load_len(ar_cmd.len),
      .load_size(ar_cmd.size),
      .load_burst(ar_cmd.burst),
      .load_user(ar_cmd.user),
      .advance(rd_beat),
      .active(rd_active),
      .free(rd_free),
      .id(rd_id),
      .tenant(rd_tenant),
      .decerr(rd_decerr),
      .line(rd_line),
      .lanes(rd_lanes),
      .last(rd_last)
  );

  akm_ingress_burst u_wr_burst (
      .clk(clk),
      .rst_n(rst_n),
      .load(aw_pop),
      .load_id(aw_cmd.id),
      .load_addr(aw_cmd.addr),
      .load_len(aw_cmd.len),
      .load_size(aw_cmd.size),
      .load_burst(aw_cmd.burst),
      .load_user(aw_cmd.user),
      .advance(w_fire),
      .active(wr_active),
      .free(wr_free),
      .id(wr_id),
      .tenant(wr_tenant),
      .decerr(wr_decerr),
      .line(wr_line),
      .lanes(wr_lanes),
      .last(wr_last)
  );

  always_ff @(posedge clk) begin
    if (aw_pop) begin
      wr_slot <= wslot_free_slot;
    end
  end

  // Beat issue
  // Reads and writes alternate when both have a beat ready. Out-of-range
  // beats skip the request register and only take their reorder or write slot.
  assign rd_bank = bank_of(rd_line);
  assign rd_slot_free = rob_free_any[rd_bank];
  assign req_load_ok = !req_valid || req.ready;
  assign rd_want = rd_active && !rd_decerr && rd_slot_free;

  assign s_axi_wready = accept_enable && wr_active
      && (wr_decerr || (req_load_ok && !(rd_want && prefer_read)));
  assign w_fire = s_axi_wvalid && s_axi_wready;
  assign wr_go = w_fire && !wr_decerr;
  assign rd_go = req_load_ok && rd_want && !wr_go;
  assign rd_beat = rd_go || (rd_active && rd_decerr && rd_slot_free);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_read <= 1'b0;
    end else if (rd_go) begin
      prefer_read <= 1'b0;
    end else if (wr_go) begin
      prefer_read <= 1'b1;
    end
  end

  // Request register toward the crossbar
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (req_load_ok) begin
      req_valid <= rd_go || wr_go;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_go) begin
      req_data.op <= OP_DEV_RD;
      req_data.src <= SOURCE;
      req_data.line <= rd_line;
      req_data.tenant <= rd_tenant;
      req_data.tag <= REQ_TAG_W'(rob_free_slot[rd_bank]);
      req_data.be <= '0;
      req_data.data <= '0;
    end else if (wr_go) begin
      req_data.op <= OP_DEV_WR;
      req_data.src <= SOURCE;
      req_data.line <= wr_line;
      req_data.tenant <= wr_tenant;
      req_data.tag <= REQ_TAG_W'(wr_slot);
      req_data.be <= s_axi_wstrb & wr_lanes;
      req_data.data <= s_axi_wdata;
    end
  end

  assign req.valid = req_valid;
  assign req.req   = req_data;

  // Read reorder buffer
  akm_ingress_rob u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .free_any(rob_free_any),
      .free_slot(rob_free_slot),
      .reserve(rd_beat),
      .reserve_bank(rd_bank),
      .reserve_id(rd_id),
      .reserve_last(rd_last),
      .reserve_decerr(rd_decerr),
      .fill_valid(fill_valid),
      .fill_slot(fill_slot),
      .fill_err(fill_err),
      .fill_data(fill_data),
      .r_valid(r_valid),
      .r_ready(s_axi_rready),
      .r_id(s_axi_rid),
      .r_data(s_axi_rdata),
      .r_resp(s_axi_rresp),
      .r_last(s_axi_rlast)
  );

  // Write slots and responses
  akm_ingress_wtrack u_wtrack (
      .clk(clk),
      .rst_n(rst_n),
      .free_any(wslot_free_any),
      .free_slot(wslot_free_slot),
      .alloc(aw_pop),
      .alloc_id(aw_cmd.id),
      .alloc_beats((AXI_LEN_W + 1)'(aw_cmd.len) + 1'b1),
      .alloc_decerr(aw_decerr),
      .beat_drop(w_fire && wr_decerr),
      .beat_drop_slot(wr_slot),
      .ack_valid(ack_valid),
      .ack_slot(ack_slot),
      .ack_err(ack_err),
      .b_valid(b_valid),
      .b_ready(s_axi_bready),
      .b_id(s_axi_bid),
      .b_resp(s_axi_bresp)
  );

  // The output queues clear on the first reset edge, so valids are also
  // gated with rst_n to keep them low for the whole reset.
  assign s_axi_rvalid = rst_n && r_valid;
  assign s_axi_bvalid = rst_n && b_valid;

  // Decode errors, one fault per burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_fault_pending <= 1'b0;
      wr_fault_pending <= 1'b0;
      fault_turn_write <= 1'b0;
    end else begin
      if (ar_pop && ar_decerr) begin
        rd_fault_pending <= 1'b1;
      end else if (fault.valid && !send_wr_fault) begin
        rd_fault_pending <= 1'b0;
      end
      if (aw_pop && aw_decerr) begin
        wr_fault_pending <= 1'b1;
      end else if (send_wr_fault) begin
        wr_fault_pending <= 1'b0;
      end
      if (fault.valid) begin
        fault_turn_write <= !send_wr_fault;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_pop && ar_decerr) begin
      rd_fault.kind   <= FLT_DECERR;
      rd_fault.source <= FAULT_SOURCE;
      rd_fault.tenant <= ar_cmd.user;
      rd_fault.line   <= ar_cmd.addr[FLAT_ADDR_W-1:LINE_OFFSET_W];
    end
    if (aw_pop && aw_decerr) begin
      wr_fault.kind   <= FLT_DECERR;
      wr_fault.source <= FAULT_SOURCE;
      wr_fault.tenant <= aw_cmd.user;
      wr_fault.line   <= aw_cmd.addr[FLAT_ADDR_W-1:LINE_OFFSET_W];
    end
  end

  assign send_wr_fault = wr_fault_pending && (!rd_fault_pending || fault_turn_write);
  assign fault.valid   = rd_fault_pending || wr_fault_pending;
  assign fault.fault   = send_wr_fault ? wr_fault : rd_fault;

endmodule
