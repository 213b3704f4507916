// Handshake rules on one AXI4 port, for the side the block drives
module tb_axi_chk
  import akm_pkg::*;
  import tb_top_pkg::*;
#(
    parameter bit BLOCK_IS_SLAVE = 1'b1,
    parameter string NAME = "axi"
) (
    input logic rst_n,
    input logic block_rst_n,
    tb_axi_if bus
);

  // Starts high so that the first edge, before any reset edge, is not judged
  logic out_of_reset = 1'b1;

  always_ff @(posedge bus.clk) out_of_reset <= rst_n;

  // The block's outputs reach the interface at the first falling edge
  logic outputs_seen = 1'b0;

  always @(negedge bus.clk) outputs_seen <= 1'b1;

  // Valid held with stable payload until taken
  aw_held :
  assert property (@(posedge bus.clk) disable iff (!rst_n || !out_of_reset)
                   bus.awvalid && !bus.awready |=> bus.awvalid && $stable(
      {bus.awid, bus.awaddr, bus.awlen, bus.awsize, bus.awburst}
  ))
  else tb_log::error($sformatf("%s: AW dropped or changed while stalled", NAME));

  w_held :
  assert property (@(posedge bus.clk) disable iff (!rst_n || !out_of_reset)
                   bus.wvalid && !bus.wready |=> bus.wvalid && $stable(
      {bus.wdata, bus.wstrb, bus.wlast}
  ))
  else tb_log::error($sformatf("%s: W dropped or changed while stalled", NAME));

  ar_held :
  assert property (@(posedge bus.clk) disable iff (!rst_n || !out_of_reset)
                   bus.arvalid && !bus.arready |=> bus.arvalid && $stable(
      {bus.arid, bus.araddr, bus.arlen, bus.arsize, bus.arburst}
  ))
  else tb_log::error($sformatf("%s: AR dropped or changed while stalled", NAME));

  r_held :
  assert property (@(posedge bus.clk) disable iff (!rst_n || !out_of_reset)
                   bus.rvalid && !bus.rready |=> bus.rvalid && $stable(
      {bus.rid, bus.rdata, bus.rresp, bus.rlast}
  ))
  else tb_log::error($sformatf("%s: R dropped or changed while stalled", NAME));

  b_held :
  assert property (@(posedge bus.clk) disable iff (!rst_n || !out_of_reset)
                   bus.bvalid && !bus.bready |=> bus.bvalid && $stable(
      {bus.bid, bus.bresp}
  ))
  else tb_log::error($sformatf("%s: B dropped or changed while stalled", NAME));

  // The block is quiet in reset and drives known values out of it
  if (BLOCK_IS_SLAVE) begin : gen_slave
    quiet_in_reset :
    assert property (@(posedge bus.clk) !rst_n && !out_of_reset |->
                     !bus.awready && !bus.wready && !bus.arready && !bus.rvalid && !bus.bvalid)
    else tb_log::error($sformatf("%s: READY or VALID high in reset", NAME));

    // The block's own rst_n falls half a cycle after rst_n, and from that cycle on the
    // handshakes must be low, so the edge that ends it is judged too
    quiet_from_fall :
    assert property (@(posedge bus.clk) outputs_seen && !block_rst_n |->
                     !bus.awready && !bus.wready && !bus.arready && !bus.rvalid && !bus.bvalid)
    else
      tb_log::error($sformatf(
                    "%s: with rst_n low AWREADY %b WREADY %b ARREADY %b RVALID %b BVALID %b",
                    NAME,
                    bus.awready,
                    bus.wready,
                    bus.arready,
                    bus.rvalid,
                    bus.bvalid
                    ));

    known :
    assert property (@(posedge bus.clk) disable iff (!rst_n) !$isunknown(
        {bus.awready, bus.wready, bus.arready, bus.rvalid, bus.bvalid}
    ))
    else tb_log::error($sformatf("%s: X on a handshake", NAME));
  end else begin : gen_master
    quiet_in_reset :
    assert property (@(posedge bus.clk) !rst_n && !out_of_reset |->
                     !bus.awvalid && !bus.wvalid && !bus.arvalid)
    else tb_log::error($sformatf("%s: VALID high in reset", NAME));

    quiet_from_fall :
    assert property (@(posedge bus.clk) outputs_seen && !block_rst_n |->
                     !bus.awvalid && !bus.wvalid && !bus.arvalid && !bus.rready && !bus.bready)
    else
      tb_log::error($sformatf(
                    "%s: with rst_n low AWVALID %b WVALID %b ARVALID %b RREADY %b BREADY %b",
                    NAME,
                    bus.awvalid,
                    bus.wvalid,
                    bus.arvalid,
                    bus.rready,
                    bus.bready
                    ));

    known :
    assert property (@(posedge bus.clk) disable iff (!rst_n) !$isunknown(
        {bus.awvalid, bus.wvalid, bus.arvalid, bus.rready, bus.bready}
    ))
    else tb_log::error($sformatf("%s: X on a handshake", NAME));
  end

endmodule
