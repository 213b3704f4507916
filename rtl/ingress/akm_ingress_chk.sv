// Checker bound to every akm_ingress.
module akm_ingress_chk
  import akm_pkg::*;
#(
    parameter int unsigned PORT = 0,
    localparam int unsigned AX_W = AXI_ID_W + AXI_ADDR_W + AXI_LEN_W + 3 + 2 + 1 + 4 + 3 + 4
        + AXI_USER_W
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                traffic_enable,
    input logic                                awvalid,
    input logic                                awready,
    input logic          [           AX_W-1:0] aw_payload,
    input logic                                wvalid,
    input logic                                wready,
    input logic          [DATA_W+STRB_W+1-1:0] w_payload,
    input logic                                wlast,
    input logic                                bvalid,
    input logic                                bready,
    input logic          [       AXI_ID_W+1:0] b_payload,
    input logic                                arvalid,
    input logic                                arready,
    input logic          [           AX_W-1:0] ar_payload,
    input logic                                rvalid,
    input logic                                rready,
    input logic          [AXI_ID_W+DATA_W+2:0] r_payload,
    input logic                                req_valid,
    input logic                                req_ready,
    input akm_line_req_t                       req_data,
    input logic                                wr_active,
    input logic                                wr_last,
    input logic                                fault_valid,
    input akm_fault_e                          fault_kind,
    input logic          [    FAULT_SRC_W-1:0] fault_source
);

  localparam int unsigned PAGE_BYTES = 1 << PAGE_OFFSET_W;

  // Address fields, unpacked from the payload in port order
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;

  assign {awaddr, awlen, awsize, awburst} = aw_payload[AX_W-AXI_ID_W-1-:AXI_ADDR_W+AXI_LEN_W+5];
  assign {araddr, arlen, arsize, arburst} = ar_payload[AX_W-AXI_ID_W-1-:AXI_ADDR_W+AXI_LEN_W+5];

  function automatic bit legal_burst(logic [PAGE_OFFSET_W-1:0] offset, logic [AXI_LEN_W-1:0] len,
                                     logic [2:0] size, logic [1:0] burst);
    int unsigned bytes;
    int unsigned start;
    bytes = 1 << size;
    start = int'(offset) & ~(bytes - 1);
    if (size > 3'(LINE_OFFSET_W)) begin
      return 1'b0;
    end
    case (burst)
      AXI_BURST_FIXED: return len < 16;
      AXI_BURST_INCR: return start + (int'(len) + 1) * bytes <= PAGE_BYTES;
      AXI_BURST_WRAP: return (len inside {1, 3, 7, 15}) && (int'(offset) == start);
      default: return 1'b0;
    endcase
  endfunction

  // AXI channels and the request channel
  akm_handshake_chk #(
      .WIDTH(AX_W)
  ) u_aw_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .payload(aw_payload)
  );

  akm_handshake_chk #(
      .WIDTH(DATA_W + STRB_W + 1)
  ) u_w_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(wvalid),
      .ready(wready),
      .payload(w_payload)
  );

  akm_handshake_chk #(
      .WIDTH(AXI_ID_W + 2)
  ) u_b_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(bvalid),
      .ready(bready),
      .payload(b_payload)
  );

  akm_handshake_chk #(
      .WIDTH(AX_W)
  ) u_ar_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .payload(ar_payload)
  );

  akm_handshake_chk #(
      .WIDTH(AXI_ID_W + DATA_W + 3)
  ) u_r_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(rvalid),
      .ready(rready),
      .payload(r_payload)
  );

  akm_handshake_chk #(
      .WIDTH($bits(akm_line_req_t))
  ) u_req_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(req_valid),
      .ready(req_ready),
      .payload(req_data)
  );

  // Quiet in reset and before traffic is enabled
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(awready || wready || arready || rvalid || bvalid))
  else $error("%m: AXI ready or valid high in reset");

  closed_until_enabled :
  assert property (@(posedge clk) !traffic_enable |-> !(awready || wready || arready))
  else $error("%m: AXI ready high before traffic is enabled");

  // Bursts the master may send: a legal type, length and size, inside 4 KiB
  legal_aw :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> legal_burst(
      awaddr[PAGE_OFFSET_W-1:0], awlen, awsize, awburst
  ))
  else
    $error(
        "%m: illegal AW burst addr %h len %0d size %0d type %0d", awaddr, awlen, awsize, awburst
    );

  legal_ar :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> legal_burst(
      araddr[PAGE_OFFSET_W-1:0], arlen, arsize, arburst
  ))
  else
    $error(
        "%m: illegal AR burst addr %h len %0d size %0d type %0d", araddr, arlen, arsize, arburst
    );

  // W only inside a burst whose AW was taken, and WLAST where the burst ends
  w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wready |-> wr_active)
  else $error("%m: W accepted before its AW");

  wlast_matches :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && wready |-> wlast == wr_last)
  else $error("%m: WLAST %0d where the burst expects %0d", wlast, wr_last);

  // Request fields
  request_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> (req_data.src == SRC_W'(PORT))
      && (req_data.op inside {OP_DEV_RD, OP_DEV_WR}))
  else $error("%m: request with op %0d src %0d", req_data.op, req_data.src);

  fault_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid |-> (fault_kind == FLT_DECERR)
      && (fault_source == FSRC_INGRESS0 + FAULT_SRC_W'(PORT)))
  else $error("%m: fault kind %0d source %0d", fault_kind, fault_source);

endmodule

bind akm_ingress akm_ingress_chk #(
    .PORT(PORT)
) u_akm_ingress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .traffic_enable(cfg.cfg.traffic_enable),
    .awvalid(s_axi_awvalid),
    .awready(s_axi_awready),
    .aw_payload({
      s_axi_awid,
      s_axi_awaddr,
      s_axi_awlen,
      s_axi_awsize,
      s_axi_awburst,
      s_axi_awlock,
      s_axi_awcache,
      s_axi_awprot,
      s_axi_awqos,
      s_axi_awuser
    }),
    .wvalid(s_axi_wvalid),
    .wready(s_axi_wready),
    .w_payload({s_axi_wdata, s_axi_wstrb, s_axi_wlast}),
    .wlast(s_axi_wlast),
    .bvalid(s_axi_bvalid),
    .bready(s_axi_bready),
    .b_payload({s_axi_bid, s_axi_bresp}),
    .arvalid(s_axi_arvalid),
    .arready(s_axi_arready),
    .ar_payload({
      s_axi_arid,
      s_axi_araddr,
      s_axi_arlen,
      s_axi_arsize,
      s_axi_arburst,
      s_axi_arlock,
      s_axi_arcache,
      s_axi_arprot,
      s_axi_arqos,
      s_axi_aruser
    }),
    .rvalid(s_axi_rvalid),
    .rready(s_axi_rready),
    .r_payload({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}),
    .req_valid(req_valid),
    .req_ready(req.ready),
    .req_data(req_data),
    .wr_active(wr_active),
    .wr_last(wr_last),
    .fault_valid(fault.valid),
    .fault_kind(fault.fault.kind),
    .fault_source(fault.fault.source)
);
