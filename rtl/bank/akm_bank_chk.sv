// Port rules of the bank, bound into every akm_bank
module akm_bank_chk
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic                    req_valid,
    input logic                    req_ready,
    input akm_op_e                 req_op,
    input logic    [    SRC_W-1:0] req_src,
    input logic    [REQ_TAG_W-1:0] req_tag,

    input logic [NUM_DEV_PORTS-1:0] rd_valid,
    input logic [    REQ_TAG_W-1:0] rd_tag,
    input logic [NUM_DEV_PORTS-1:0] wr_valid,
    input logic [    REQ_TAG_W-1:0] wr_tag,

    input logic            grant_valid,
    input logic            grant_ready,
    input akm_host_grant_t grant,
    input logic            grant_push,
    input logic            grant_queue_ready,
    input logic            snoop_valid,
    input logic            snoop_ready,
    input akm_d2h_snp_t    snoop,
    input logic            goack_push,
    input logic            goack_queue_ready,
    input logic            snoop_done_push,
    input logic            snoop_done_queue_ready,

    input logic          lane_req_valid,
    input logic          lane_req_ready,
    input akm_lane_req_t lane_req,
    input logic          lane_push,
    input logic          lane_queue_ready,

    input logic       pipe_fault_valid,
    input akm_fault_t pipe_fault,
    input logic       fault_valid,
    input akm_fault_t fault,

    input logic                       flip_req_valid,
    input logic                       flip_req_ready,
    input logic                       flip_req_refused,
    input logic [PAGE_W+TENANT_W-1:0] flip_req
);

  logic [NUM_DEV_PORTS-1:0][ROB_SLOTS*2-1:0] reads_open;
  // A write slot stands for a whole burst, so several line writes may share it
  int unsigned writes_open[NUM_DEV_PORTS][2**REQ_TAG_W];
  int unsigned host_open;
  logic accept;

  assign accept = req_valid && req_ready;

  // Nothing offered or accepted in reset, nothing taken before the clear.
  // Outputs are registered and cleared by the first reset edge, so the check
  // starts one cycle into reset. The flag starts at zero for that reason.
  bit reset_seen;

  initial begin
    reset_seen = 1'b0;
  end

  always @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  quiet_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |->
      !req_ready && !grant_valid && !snoop_valid && !lane_req_valid && rd_valid == '0 &&
      wr_valid == '0 && !fault_valid)
  else $error("%m: bank active in reset");

  no_request_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !req_ready)
  else $error("%m: request accepted before the tag clear ended");

  // Queues that are never allowed to refuse
  grant_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) grant_push |-> grant_queue_ready)
  else $error("%m: grant pushed into a full queue");

  goack_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) goack_push |-> goack_queue_ready)
  else $error("%m: GoAck lost");

  snoop_done_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_done_push |-> snoop_done_queue_ready)
  else $error("%m: snoop result lost");

  // No fault is dropped: a pipeline fault goes out the next cycle
  akm_fault_t pipe_fault_last;

  always @(posedge clk) begin
    pipe_fault_last <= pipe_fault;
  end

  pipe_fault_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_fault_valid |=> fault_valid && fault == pipe_fault_last)
  else $error("%m: pipeline fault not sent");

  lane_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) lane_push |-> lane_queue_ready)
  else $error("%m: lane request pushed into a full queue");

  // Every device request gets exactly one answer with its tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open  <= '0;
      writes_open <= '{default: 0};
      host_open   <= 0;
    end else begin
      for (int p = 0; p < NUM_DEV_PORTS; p++) begin
        int unsigned opened;
        int unsigned closed;
        opened = (accept && req_op == OP_DEV_WR && req_src == SRC_W'(p)) ? 1 : 0;
        closed = wr_valid[p] ? 1 : 0;
        if (rd_valid[p]) begin
          assert (reads_open[p][rd_tag])
          else $error("%m: read answer on port %0d tag %0d with none open", p, rd_tag);
          reads_open[p][rd_tag] <= 1'b0;
        end
        if (wr_valid[p]) begin
          assert (writes_open[p][wr_tag] != 0)
          else $error("%m: write answer on port %0d tag %0d with none open", p, wr_tag);
        end
        // A slot opened and closed in one cycle keeps its count
        if (opened != 0 && !(closed != 0 && req_tag == wr_tag)) begin
          writes_open[p][req_tag] <= writes_open[p][req_tag] + 1;
        end
        if (closed != 0 && !(opened != 0 && req_tag == wr_tag) && writes_open[p][wr_tag] != 0) begin
          writes_open[p][wr_tag] <= writes_open[p][wr_tag] - 1;
        end
      end
      if (accept && req_op == OP_DEV_RD) begin
        assert (!reads_open[req_src[DEV_PORT_W-1:0]][req_tag])
        else $error("%m: read tag %0d reused while open", req_tag);
        reads_open[req_src[DEV_PORT_W-1:0]][req_tag] <= 1'b1;
      end
      host_open <= host_open + ((accept && req_src == SRC_HOST) ? 1 : 0) - (grant_push ? 1 : 0);
      assert (!grant_push || host_open + ((accept && req_src == SRC_HOST) ? 1 : 0) > 0)
      else $error("%m: grant with no host request open");
    end
  end

  at_most_one_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_valid))
  else $error("%m: two read answers in one cycle");

  // Valid/ready channels
  akm_handshake_chk #(
      .WIDTH($bits(akm_host_grant_t))
  ) u_grant_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(grant_valid),
      .ready(grant_ready),
      .payload(grant)
  );

  akm_handshake_chk #(
      .WIDTH($bits(akm_d2h_snp_t))
  ) u_snoop_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(snoop_valid),
      .ready(snoop_ready),
      .payload(snoop)
  );

  akm_handshake_chk #(
      .WIDTH($bits(akm_lane_req_t))
  ) u_lane_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(lane_req_valid),
      .ready(lane_req_ready),
      .payload(lane_req)
  );

  // The flip request is held until the engine takes it, and a refusal only
  // comes with a take
  akm_handshake_chk #(
      .WIDTH(PAGE_W + TENANT_W)
  ) u_flip_req_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(flip_req_valid),
      .ready(flip_req_ready),
      .payload(flip_req)
  );

  flip_refused_with_take :
  assert property (@(posedge clk) disable iff (!rst_n) flip_req_refused |-> flip_req_ready)
  else $error("%m: flip request refused without req_ready");

endmodule

bind akm_bank akm_bank_chk u_akm_bank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .req_valid(req.valid),
    .req_ready(req.ready),
    .req_op(req.req.op),
    .req_src(req.req.src),
    .req_tag(req.req.tag),
    .rd_valid(rd_valid),
    .rd_tag(rd_rsp.tag),
    .wr_valid(wr_valid),
    .wr_tag(wr_rsp.tag),
    .grant_valid(host.grant_valid),
    .grant_ready(host.grant_ready),
    .grant(host.grant),
    .grant_push(grant_push),
    .grant_queue_ready(grant_queue_ready),
    .snoop_valid(host.snoop_valid),
    .snoop_ready(host.snoop_ready),
    .snoop(host.snoop),
    .goack_push(host.goack_valid),
    .goack_queue_ready(goack_queue_ready),
    .snoop_done_push(host.snoop_done_valid),
    .snoop_done_queue_ready(snoop_done_queue_ready),
    .lane_req_valid(lane.req_valid),
    .lane_req_ready(lane.req_ready),
    .lane_req(lane.req),
    .lane_push(lane_push),
    .lane_queue_ready(lane_queue_ready),
    .pipe_fault_valid(pipe_fault_valid),
    .pipe_fault(pipe_fault),
    .fault_valid(fault.valid),
    .fault(fault.fault),
    .flip_req_valid(flip.req_valid),
    .flip_req_ready(flip.req_ready),
    .flip_req_refused(flip.req_refused),
    .flip_req({flip.req_page, flip.req_tenant})
);
