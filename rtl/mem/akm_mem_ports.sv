// Memory ports: four HBM and two DDR5 AXI4 masters shared by the lanes, the
// walker, the migration engine and the frame allocator.
// A request goes into the queue of its source at the port it names, each
// port issues round-robin over sources, and answers come back in whatever
// order memory returns them. Every source takes at most one answer per
// cycle, chosen fairly among the ports that hold answers for it.
module akm_mem_ports
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    akm_mem_if.port src[NUM_MEM_SOURCES],

    // HBM AXI4 master ports
    output logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_awid,
    output logic [NUM_HBM_PORTS-1:0][MEM_ADDR_W-1:0] hbm_axi_awaddr,
    output logic [NUM_HBM_PORTS-1:0][AXI_LEN_W-1:0] hbm_axi_awlen,
    output logic [NUM_HBM_PORTS-1:0][2:0] hbm_axi_awsize,
    output logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_awburst,
    output logic [NUM_HBM_PORTS-1:0] hbm_axi_awvalid,
    input logic [NUM_HBM_PORTS-1:0] hbm_axi_awready,
    output logic [NUM_HBM_PORTS-1:0][DATA_W-1:0] hbm_axi_wdata,
    output logic [NUM_HBM_PORTS-1:0][STRB_W-1:0] hbm_axi_wstrb,
    output logic [NUM_HBM_PORTS-1:0] hbm_axi_wlast,
    output logic [NUM_HBM_PORTS-1:0] hbm_axi_wvalid,
    input logic [NUM_HBM_PORTS-1:0] hbm_axi_wready,
    input logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_bid,
    input logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_bresp,
    input logic [NUM_HBM_PORTS-1:0] hbm_axi_bvalid,
    output logic [NUM_HBM_PORTS-1:0] hbm_axi_bready,
    output logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_arid,
    output logic [NUM_HBM_PORTS-1:0][MEM_ADDR_W-1:0] hbm_axi_araddr,
    output logic [NUM_HBM_PORTS-1:0][AXI_LEN_W-1:0] hbm_axi_arlen,
    output logic [NUM_HBM_PORTS-1:0][2:0] hbm_axi_arsize,
    output logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_arburst,
    output logic [NUM_HBM_PORTS-1:0] hbm_axi_arvalid,
    input logic [NUM_HBM_PORTS-1:0] hbm_axi_arready,
    input logic [NUM_HBM_PORTS-1:0][MEM_ID_W-1:0] hbm_axi_rid,
    input logic [NUM_HBM_PORTS-1:0][DATA_W-1:0] hbm_axi_rdata,
    input logic [NUM_HBM_PORTS-1:0][1:0] hbm_axi_rresp,
    input logic [NUM_HBM_PORTS-1:0] hbm_axi_rlast,
    input logic [NUM_HBM_PORTS-1:0] hbm_axi_rvalid,
    output logic [NUM_HBM_PORTS-1:0] hbm_axi_rready,

    // DDR5 AXI4 master ports
    output logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_awid,
    output logic [NUM_DDR_PORTS-1:0][MEM_ADDR_W-1:0] ddr_axi_awaddr,
    output logic [NUM_DDR_PORTS-1:0][AXI_LEN_W-1:0] ddr_axi_awlen,
    output logic [NUM_DDR_PORTS-1:0][2:0] ddr_axi_awsize,
    output logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_awburst,
    output logic [NUM_DDR_PORTS-1:0] ddr_axi_awvalid,
    input logic [NUM_DDR_PORTS-1:0] ddr_axi_awready,
    output logic [NUM_DDR_PORTS-1:0][DATA_W-1:0] ddr_axi_wdata,
    output logic [NUM_DDR_PORTS-1:0][STRB_W-1:0] ddr_axi_wstrb,
    output logic [NUM_DDR_PORTS-1:0] ddr_axi_wlast,
    output logic [NUM_DDR_PORTS-1:0] ddr_axi_wvalid,
    input logic [NUM_DDR_PORTS-1:0] ddr_axi_wready,
    input logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_bid,
    input logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_bresp,
    input logic [NUM_DDR_PORTS-1:0] ddr_axi_bvalid,
    output logic [NUM_DDR_PORTS-1:0] ddr_axi_bready,
    output logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_arid,
    output logic [NUM_DDR_PORTS-1:0][MEM_ADDR_W-1:0] ddr_axi_araddr,
    output logic [NUM_DDR_PORTS-1:0][AXI_LEN_W-1:0] ddr_axi_arlen,
    output logic [NUM_DDR_PORTS-1:0][2:0] ddr_axi_arsize,
    output logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_arburst,
    output logic [NUM_DDR_PORTS-1:0] ddr_axi_arvalid,
    input logic [NUM_DDR_PORTS-1:0] ddr_axi_arready,
    input logic [NUM_DDR_PORTS-1:0][MEM_ID_W-1:0] ddr_axi_rid,
    input logic [NUM_DDR_PORTS-1:0][DATA_W-1:0] ddr_axi_rdata,
    input logic [NUM_DDR_PORTS-1:0][1:0] ddr_axi_rresp,
    input logic [NUM_DDR_PORTS-1:0] ddr_axi_rlast,
    input logic [NUM_DDR_PORTS-1:0] ddr_axi_rvalid,
    output logic [NUM_DDR_PORTS-1:0] ddr_axi_rready
);

  // Source side, flattened
  logic [NUM_MEM_SOURCES-1:0] source_valid;
  logic [NUM_MEM_SOURCES-1:0] source_ready;
  akm_mem_req_t source_req[NUM_MEM_SOURCES];
  logic [NUM_MEM_SOURCES-1:0] rsp_valid_q;

  for (genvar s = 0; s < NUM_MEM_SOURCES; s++) begin : g_source
    assign source_valid[s] = src[s].req_valid;
    assign source_req[s] = src[s].req;
    assign src[s].req_ready = source_ready[s];
    assign src[s].rsp_valid = rsp_valid_q[s];
  end

  // Port side, HBM first
  logic [NUM_MEM_PORTS-1:0][MEM_ID_W-1:0] awid;
  logic [NUM_MEM_PORTS-1:0][MEM_ADDR_W-1:0] awaddr;
  logic [NUM_MEM_PORTS-1:0][AXI_LEN_W-1:0] awlen;
  logic [NUM_MEM_PORTS-1:0][2:0] awsize;
  logic [NUM_MEM_PORTS-1:0][1:0] awburst;
  logic [NUM_MEM_PORTS-1:0] awvalid;
  logic [NUM_MEM_PORTS-1:0] awready;
  logic [NUM_MEM_PORTS-1:0][DATA_W-1:0] wdata;
  logic [NUM_MEM_PORTS-1:0][STRB_W-1:0] wstrb;
  logic [NUM_MEM_PORTS-1:0] wlast;
  logic [NUM_MEM_PORTS-1:0] wvalid;
  logic [NUM_MEM_PORTS-1:0] wready;
  logic [NUM_MEM_PORTS-1:0][MEM_ID_W-1:0] bid;
  logic [NUM_MEM_PORTS-1:0][1:0] bresp;
  logic [NUM_MEM_PORTS-1:0] bvalid;
  logic [NUM_MEM_PORTS-1:0] bready;
  logic [NUM_MEM_PORTS-1:0][MEM_ID_W-1:0] arid;
  logic [NUM_MEM_PORTS-1:0][MEM_ADDR_W-1:0] araddr;
  logic [NUM_MEM_PORTS-1:0][AXI_LEN_W-1:0] arlen;
  logic [NUM_MEM_PORTS-1:0][2:0] arsize;
  logic [NUM_MEM_PORTS-1:0][1:0] arburst;
  logic [NUM_MEM_PORTS-1:0] arvalid;
  logic [NUM_MEM_PORTS-1:0] arready;
  logic [NUM_MEM_PORTS-1:0][MEM_ID_W-1:0] rid;
  logic [NUM_MEM_PORTS-1:0][DATA_W-1:0] rdata;
  logic [NUM_MEM_PORTS-1:0][1:0] rresp;
  logic [NUM_MEM_PORTS-1:0] rlast;
  logic [NUM_MEM_PORTS-1:0] rvalid;
  logic [NUM_MEM_PORTS-1:0] rready;

  assign hbm_axi_awid = awid[NUM_HBM_PORTS-1:0];
  assign hbm_axi_awaddr = awaddr[NUM_HBM_PORTS-1:0];
  assign hbm_axi_awlen = awlen[NUM_HBM_PORTS-1:0];
  assign hbm_axi_awsize = awsize[NUM_HBM_PORTS-1:0];
  assign hbm_axi_awburst = awburst[NUM_HBM_PORTS-1:0];
  assign hbm_axi_awvalid = awvalid[NUM_HBM_PORTS-1:0];
  assign hbm_axi_wdata = wdata[NUM_HBM_PORTS-1:0];
  assign hbm_axi_wstrb = wstrb[NUM_HBM_PORTS-1:0];
  assign hbm_axi_wlast = wlast[NUM_HBM_PORTS-1:0];
  assign hbm_axi_wvalid = wvalid[NUM_HBM_PORTS-1:0];
  assign hbm_axi_bready = bready[NUM_HBM_PORTS-1:0];
  assign hbm_axi_arid = arid[NUM_HBM_PORTS-1:0];
  assign hbm_axi_araddr = araddr[NUM_HBM_PORTS-1:0];
  assign hbm_axi_arlen = arlen[NUM_HBM_PORTS-1:0];
  assign hbm_axi_arsize = arsize[NUM_HBM_PORTS-1:0];
  assign hbm_axi_arburst = arburst[NUM_HBM_PORTS-1:0];
  assign hbm_axi_arvalid = arvalid[NUM_HBM_PORTS-1:0];
  assign hbm_axi_rready = rready[NUM_HBM_PORTS-1:0];

  assign ddr_axi_awid = awid[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_awaddr = awaddr[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_awlen = awlen[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_awsize = awsize[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_awburst = awburst[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_awvalid = awvalid[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_wdata = wdata[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_wstrb = wstrb[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_wlast = wlast[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_wvalid = wvalid[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_bready = bready[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_arid = arid[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_araddr = araddr[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_arlen = arlen[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_arsize = arsize[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_arburst = arburst[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_arvalid = arvalid[NUM_MEM_PORTS-1:NUM_HBM_PORTS];
  assign ddr_axi_rready = rready[NUM_MEM_PORTS-1:NUM_HBM_PORTS];

  assign awready = {ddr_axi_awready, hbm_axi_awready};
  assign wready = {ddr_axi_wready, hbm_axi_wready};
  assign bid = {ddr_axi_bid, hbm_axi_bid};
  assign bresp = {ddr_axi_bresp, hbm_axi_bresp};
  assign bvalid = {ddr_axi_bvalid, hbm_axi_bvalid};
  assign arready = {ddr_axi_arready, hbm_axi_arready};
  assign rid = {ddr_axi_rid, hbm_axi_rid};
  assign rdata = {ddr_axi_rdata, hbm_axi_rdata};
  assign rresp = {ddr_axi_rresp, hbm_axi_rresp};
  assign rlast = {ddr_axi_rlast, hbm_axi_rlast};
  assign rvalid = {ddr_axi_rvalid, hbm_axi_rvalid};

  // Requests into the queue of their (source, port) pair
  logic [NUM_MEM_PORTS-1:0][NUM_MEM_SOURCES-1:0] read_valid;
  logic [NUM_MEM_PORTS-1:0][NUM_MEM_SOURCES-1:0] read_ready;
  logic [NUM_MEM_PORTS-1:0][NUM_MEM_SOURCES-1:0] write_valid;
  logic [NUM_MEM_PORTS-1:0][NUM_MEM_SOURCES-1:0] write_ready;

  // A request that names no port is never accepted, and the checker flags it.
  // A port's write_ready says whether a write from the source would win there
  // this cycle, whatever the source requests, so it is selected by port like
  // the read room.
  always_comb begin
    for (int unsigned s = 0; s < NUM_MEM_SOURCES; s++) begin
      logic read_room;
      logic write_room;
      read_room  = 1'b0;
      write_room = 1'b0;
      for (int unsigned p = 0; p < NUM_MEM_PORTS; p++) begin
        read_valid[p][s] = rst_n && source_valid[s] && !source_req[s].write
            && (source_req[s].port == MEM_PORT_W'(p));
        write_valid[p][s] = rst_n && source_valid[s] && source_req[s].write
            && (source_req[s].port == MEM_PORT_W'(p));
        if (source_req[s].port == MEM_PORT_W'(p)) begin
          read_room  = read_ready[p][s];
          write_room = write_ready[p][s];
        end
      end
      source_ready[s] = rst_n && (source_req[s].write ? write_room : read_room);
    end
  end

  // Ports
  logic [NUM_MEM_PORTS-1:0] read_offer_valid;
  logic [NUM_MEM_PORTS-1:0][MEM_SRC_W-1:0] read_offer_source;
  logic [NUM_MEM_PORTS-1:0] read_offer_accept;
  logic [NUM_MEM_PORTS-1:0] read_answer_valid;
  logic [NUM_MEM_PORTS-1:0][MEM_SRC_W-1:0] read_answer_source;
  akm_mem_rsp_t read_answer[NUM_MEM_PORTS];
  logic [NUM_MEM_PORTS-1:0] write_offer_valid;
  logic [NUM_MEM_PORTS-1:0][MEM_SRC_W-1:0] write_offer_source;
  logic [NUM_MEM_PORTS-1:0] write_offer_accept;
  logic [NUM_MEM_PORTS-1:0] write_answer_valid;
  logic [NUM_MEM_PORTS-1:0][MEM_SRC_W-1:0] write_answer_source;
  akm_mem_rsp_t write_answer[NUM_MEM_PORTS];
  logic unused_answer_tracking;

  assign unused_answer_tracking = ^{read_answer_valid, read_answer_source, write_answer_valid,
                                    write_answer_source, rlast};

  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_port
    akm_mem_port u_port (
        .clk(clk),
        .rst_n(rst_n),
        .read_valid(read_valid[p]),
        .read_ready(read_ready[p]),
        .write_valid(write_valid[p]),
        .write_ready(write_ready[p]),
        .source_req(source_req),
        .read_offer_valid(read_offer_valid[p]),
        .read_offer_source(read_offer_source[p]),
        .read_offer_accept(read_offer_accept[p]),
        .read_answer_valid(read_answer_valid[p]),
        .read_answer_source(read_answer_source[p]),
        .read_answer(read_answer[p]),
        .write_offer_valid(write_offer_valid[p]),
        .write_offer_source(write_offer_source[p]),
        .write_offer_accept(write_offer_accept[p]),
        .write_answer_valid(write_answer_valid[p]),
        .write_answer_source(write_answer_source[p]),
        .write_answer(write_answer[p]),
        .axi_awid(awid[p]),
        .axi_awaddr(awaddr[p]),
        .axi_awlen(awlen[p]),
        .axi_awsize(awsize[p]),
        .axi_awburst(awburst[p]),
        .axi_awvalid(awvalid[p]),
        .axi_awready(awready[p]),
        .axi_wdata(wdata[p]),
        .axi_wstrb(wstrb[p]),
        .axi_wlast(wlast[p]),
        .axi_wvalid(wvalid[p]),
        .axi_wready(wready[p]),
        .axi_bid(bid[p]),
        .axi_bresp(bresp[p]),
        .axi_bvalid(bvalid[p]),
        .axi_bready(bready[p]),
        .axi_arid(arid[p]),
        .axi_araddr(araddr[p]),
        .axi_arlen(arlen[p]),
        .axi_arsize(arsize[p]),
        .axi_arburst(arburst[p]),
        .axi_arvalid(arvalid[p]),
        .axi_arready(arready[p]),
        .axi_rid(rid[p]),
        .axi_rdata(rdata[p]),
        .axi_rresp(rresp[p]),
        .axi_rlast(rlast[p]),
        .axi_rvalid(rvalid[p]),
        .axi_rready(rready[p])
    );
  end

  // Answer matching. Every port offers one read and one write answer, each
  // to one source. A source picks round-robin among the ports offering it a
  // read and among those offering a write, then takes the read or the write
  // winner in turn.
  logic [NUM_MEM_SOURCES-1:0][NUM_MEM_PORTS-1:0] read_offered;
  logic [NUM_MEM_SOURCES-1:0][NUM_MEM_PORTS-1:0] write_offered;
  logic [NUM_MEM_SOURCES-1:0][NUM_MEM_PORTS-1:0] read_chosen;
  logic [NUM_MEM_SOURCES-1:0][NUM_MEM_PORTS-1:0] write_chosen;
  logic [NUM_MEM_SOURCES-1:0][MEM_PORT_W-1:0] read_port;
  logic [NUM_MEM_SOURCES-1:0][MEM_PORT_W-1:0] write_port;
  logic [NUM_MEM_SOURCES-1:0] read_waiting;
  logic [NUM_MEM_SOURCES-1:0] write_waiting;
  logic [NUM_MEM_SOURCES-1:0] take_read;
  logic [NUM_MEM_SOURCES-1:0] take_write;
  logic [NUM_MEM_SOURCES-1:0] prefer_write;
  logic unused_port_index;

  assign unused_port_index = ^{read_port, write_port};

  always_comb begin
    for (int unsigned s = 0; s < NUM_MEM_SOURCES; s++) begin
      for (int unsigned p = 0; p < NUM_MEM_PORTS; p++) begin
        read_offered[s][p]  = read_offer_valid[p] && (read_offer_source[p] == MEM_SRC_W'(s));
        write_offered[s][p] = write_offer_valid[p] && (write_offer_source[p] == MEM_SRC_W'(s));
      end
    end
  end

  for (genvar s = 0; s < NUM_MEM_SOURCES; s++) begin : g_answer_arb
    akm_rr_arb #(
        .N(NUM_MEM_PORTS)
    ) u_read_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(read_offered[s]),
        .advance(take_read[s]),
        .grant(read_chosen[s]),
        .grant_idx(read_port[s]),
        .grant_valid(read_waiting[s])
    );

    akm_rr_arb #(
        .N(NUM_MEM_PORTS)
    ) u_write_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(write_offered[s]),
        .advance(take_write[s]),
        .grant(write_chosen[s]),
        .grant_idx(write_port[s]),
        .grant_valid(write_waiting[s])
    );

    assign take_write[s] = write_waiting[s] && (!read_waiting[s] || prefer_write[s]);
    assign take_read[s]  = read_waiting[s] && !take_write[s];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_write <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_MEM_SOURCES; s++) begin
        if (read_waiting[s] && write_waiting[s]) begin
          prefer_write[s] <= !take_write[s];
        end
      end
    end
  end

  always_comb begin
    read_offer_accept  = '0;
    write_offer_accept = '0;
    for (int unsigned s = 0; s < NUM_MEM_SOURCES; s++) begin
      read_offer_accept  = read_offer_accept | (read_chosen[s] & {NUM_MEM_PORTS{take_read[s]}});
      write_offer_accept = write_offer_accept | (write_chosen[s] & {NUM_MEM_PORTS{take_write[s]}});
    end
  end

  // Answers reach their sources two cycles after the accept. The port a
  // source takes from is kept one-hot, so the answer register is fed by an
  // AND-OR of the six read answers and the six write answers.
  logic [NUM_MEM_SOURCES-1:0] deliver_valid_q;
  logic [NUM_MEM_SOURCES-1:0][NUM_MEM_PORTS-1:0] deliver_read_q;
  logic [NUM_MEM_SOURCES-1:0][NUM_MEM_PORTS-1:0] deliver_write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deliver_valid_q <= '0;
      deliver_read_q <= '0;
      deliver_write_q <= '0;
      rsp_valid_q <= '0;
    end else begin
      deliver_valid_q <= take_read | take_write;
      for (int unsigned s = 0; s < NUM_MEM_SOURCES; s++) begin
        deliver_read_q[s]  <= read_chosen[s] & {NUM_MEM_PORTS{take_read[s]}};
        deliver_write_q[s] <= write_chosen[s] & {NUM_MEM_PORTS{take_write[s]}};
      end
      rsp_valid_q <= deliver_valid_q;
    end
  end

  // One answer register per source. As an array of 524-bit words the
  // registers would be inferred as a memory over the flow's 4,096-bit limit.
  // The register loads every cycle, without an enable, because rsp means
  // nothing while rsp_valid is low and the enable would cost a mux per bit.
  // Write answers carry no data, so only read answers feed the data field.
  for (genvar s = 0; s < NUM_MEM_SOURCES; s++) begin : g_answer_reg
    akm_mem_rsp_t rsp_next;
    akm_mem_rsp_t rsp_q;

    always_comb begin
      rsp_next = '0;
      rsp_next.write = |deliver_write_q[s];
      for (int unsigned p = 0; p < NUM_MEM_PORTS; p++) begin
        rsp_next.tag = rsp_next.tag | ({MEM_TAG_W{deliver_read_q[s][p]}} & read_answer[p].tag)
            | ({MEM_TAG_W{deliver_write_q[s][p]}} & write_answer[p].tag);
        rsp_next.resp = rsp_next.resp | ({2{deliver_read_q[s][p]}} & read_answer[p].resp)
            | ({2{deliver_write_q[s][p]}} & write_answer[p].resp);
        rsp_next.data = rsp_next.data | ({DATA_W{deliver_read_q[s][p]}} & read_answer[p].data);
      end
    end

    always_ff @(posedge clk) begin
      rsp_q <= rsp_next;
    end

    assign src[s].rsp = rsp_q;
  end

endmodule
