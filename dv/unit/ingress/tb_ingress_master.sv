// AXI4 master and scoreboard for one device port
module tb_ingress_master
  import akm_pkg::*;
  import tb_ingress_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic [  AXI_ID_W-1:0] awid,
    output logic [AXI_ADDR_W-1:0] awaddr,
    output logic [ AXI_LEN_W-1:0] awlen,
    output logic [           2:0] awsize,
    output logic [           1:0] awburst,
    output logic                  awlock,
    output logic [AXI_USER_W-1:0] awuser,
    output logic                  awvalid,
    input  logic                  awready,
    output logic [    DATA_W-1:0] wdata,
    output logic [    STRB_W-1:0] wstrb,
    output logic                  wlast,
    output logic                  wvalid,
    input  logic                  wready,
    input  logic [  AXI_ID_W-1:0] bid,
    input  logic [           1:0] bresp,
    input  logic                  bvalid,
    output logic                  bready,
    output logic [  AXI_ID_W-1:0] arid,
    output logic [AXI_ADDR_W-1:0] araddr,
    output logic [ AXI_LEN_W-1:0] arlen,
    output logic [           2:0] arsize,
    output logic [           1:0] arburst,
    output logic                  arlock,
    output logic [AXI_USER_W-1:0] aruser,
    output logic                  arvalid,
    input  logic                  arready,
    input  logic [  AXI_ID_W-1:0] rid,
    input  logic [    DATA_W-1:0] rdata,
    input  logic [           1:0] rresp,
    input  logic                  rlast,
    input  logic                  rvalid,
    output logic                  rready
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;

  tb_burst ar_pending[$];
  tb_burst aw_pending[$];
  tb_burst w_pending[$];
  tb_burst read_expect[NUM_IDS][$];
  tb_burst write_expect[NUM_IDS][$];
  int unsigned w_beat;
  int unsigned generated;
  int unsigned reads_open;
  int unsigned writes_open;

  function automatic void drop_all();
    // Writes cut by reset may have landed in part
    foreach (write_expect[i]) begin
      foreach (write_expect[i][k]) begin
        foreach (write_expect[i][k].lines[line]) begin
          unknown_lines[line] = 1'b1;
        end
        unlock(write_expect[i][k]);
      end
      write_expect[i].delete();
    end
    foreach (read_expect[i]) begin
      foreach (read_expect[i][k]) begin
        unlock(read_expect[i][k]);
      end
      read_expect[i].delete();
    end
    foreach (aw_pending[k]) begin
      unlock(aw_pending[k]);
    end
    foreach (ar_pending[k]) begin
      unlock(ar_pending[k]);
    end
    ar_pending.delete();
    aw_pending.delete();
    w_pending.delete();
    w_beat = 0;
    reads_open = 0;
    writes_open = 0;
  endfunction

  function automatic void check_r();
    tb_burst item;
    int unsigned beat;
    logic [1:0] resp;
    line_t line;
    if (read_expect[rid].size() == 0) begin
      fail($sformatf("port %0d: R beat for ID %0d with no read open", PORT, rid));
      return;
    end
    item = read_expect[rid][0];
    beat = item.beats_done;
    line = item.beat_line[beat];
    resp = item.decerr ? AXI_RESP_DECERR : is_poisoned(line) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    if (rresp != resp) begin
      fail($sformatf("%s beat %0d: RRESP %0d, expected %0d", item.describe(), beat, rresp, resp));
    end
    if (rlast != (beat == item.len)) begin
      fail($sformatf("%s beat %0d: RLAST %0d", item.describe(), beat, rlast));
    end
    if (item.decerr) begin
      if (rdata != '0) begin
        fail($sformatf("%s beat %0d: DECERR data not zero", item.describe(), beat));
      end
    end else if (resp == AXI_RESP_OKAY && !unknown_lines.exists(line)) begin
      if (rdata != expected_line(line)) begin
        fail($sformatf(
             "%s beat %0d line %h: data %h, expected %h",
             item.describe(),
             beat,
             line,
             rdata,
             expected_line(
                 line
             )
             ));
      end
    end
    item.beats_done++;
    r_beats[PORT]++;
    if (item.beats_done == item.len + 1) begin
      void'(read_expect[rid].pop_front());
      unlock(item);
      reads_open--;
    end
  endfunction

  function automatic void check_b();
    tb_burst item;
    if (write_expect[bid].size() == 0) begin
      fail($sformatf("port %0d: B for ID %0d with no write open", PORT, bid));
      return;
    end
    item = write_expect[bid].pop_front();
    if (w_pending.size() != 0 && w_pending[0] == item) begin
      fail($sformatf("%s: B before its last W beat", item.describe()));
    end
    if (bresp != item.write_response()) begin
      fail($sformatf("%s: BRESP %0d, expected %0d", item.describe(), bresp, item.write_response()));
    end
    apply_write(item);
    unlock(item);
    writes_open--;
  endfunction

  function automatic void try_generate();
    tb_burst item;
    bit write;
    if (!stimulus_on || (!unlimited_bursts && generated >= bursts_per_port)) begin
      return;
    end
    if (reads_open + writes_open >= max_outstanding) begin
      return;
    end
    write = ($urandom_range(99) < write_percent);
    item  = new_burst(PORT, write);
    if (!try_lock(item)) begin
      return;
    end
    generated++;
    if (write) begin
      aw_pending.push_back(item);
      w_pending.push_back(item);
      writes_open++;
    end else begin
      ar_pending.push_back(item);
      reads_open++;
    end
  endfunction

  function automatic void accept_address(tb_burst item);
    expected_bank_requests[PORT] += item.bank_beats();
    if (item.decerr) begin
      fault_expect[PORT].push_back('{tenant: item.user,
                                   line: item.addr[FLAT_ADDR_W-1:LINE_OFFSET_W]});
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_all();
      arvalid <= 1'b0;
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      rready  <= 1'b0;
      bready  <= 1'b0;
      master_idle[PORT] = 1'b0;
    end else begin
      // Transfers of this edge
      if (arvalid && arready) begin
        accept_address(ar_pending[0]);
        read_expect[ar_pending[0].id].push_back(ar_pending[0]);
        void'(ar_pending.pop_front());
      end
      if (awvalid && awready) begin
        accept_address(aw_pending[0]);
        write_expect[aw_pending[0].id].push_back(aw_pending[0]);
        void'(aw_pending.pop_front());
      end
      if (wvalid && wready) begin
        w_beat++;
        if (w_beat == w_pending[0].len + 1) begin
          void'(w_pending.pop_front());
          w_beat = 0;
        end
      end
      if (rvalid && rready) begin
        check_r();
      end
      if (bvalid && bready) begin
        check_b();
      end

      try_generate();

      // Next values
      if (!arvalid || arready) begin
        if (ar_pending.size() != 0 && $urandom_range(99) < ax_valid_percent) begin
          arvalid <= 1'b1;
          arid <= ar_pending[0].id;
          araddr <= ar_pending[0].addr;
          arlen <= AXI_LEN_W'(ar_pending[0].len);
          arsize <= 3'(ar_pending[0].size);
          arburst <= ar_pending[0].burst;
          arlock <= ar_pending[0].lock;
          aruser <= ar_pending[0].user;
        end else begin
          arvalid <= 1'b0;
        end
      end
      if (!awvalid || awready) begin
        if (aw_pending.size() != 0 && $urandom_range(99) < ax_valid_percent) begin
          awvalid <= 1'b1;
          awid <= aw_pending[0].id;
          awaddr <= aw_pending[0].addr;
          awlen <= AXI_LEN_W'(aw_pending[0].len);
          awsize <= 3'(aw_pending[0].size);
          awburst <= aw_pending[0].burst;
          awlock <= aw_pending[0].lock;
          awuser <= aw_pending[0].user;
        end else begin
          awvalid <= 1'b0;
        end
      end
      if (!wvalid || wready) begin
        if (w_pending.size() != 0 && $urandom_range(99) < w_valid_percent) begin
          wvalid <= 1'b1;
          wdata  <= w_pending[0].wdata[w_beat];
          wstrb  <= w_pending[0].wstrb[w_beat];
          wlast  <= (w_beat == w_pending[0].len);
        end else begin
          wvalid <= 1'b0;
        end
      end
      rready <= ($urandom_range(99) < rready_percent);
      bready <= ($urandom_range(99) < bready_percent);

      master_idle[PORT] = (!stimulus_on || (!unlimited_bursts && generated >= bursts_per_port))
          && (reads_open == 0) && (writes_open == 0);
    end
  end

endmodule
