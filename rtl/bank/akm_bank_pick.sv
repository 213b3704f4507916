// S0 of the bank pipeline: picks the one op that enters S1 this cycle. A
// GoAck goes first, then a snoop result, then a fill whose data is in, then
// the scrub of a failed write-back, then a woken host request from the park
// array, then a woken replay, and a new request from the crossbar only when
// none of those is waiting. A new request is taken only with room left for it
// in the replay queue, and a host op only
// with room for its grant.
module akm_bank_pick
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic init_done,

    input  logic                   goack_valid,
    input  logic [LINE_ADDR_W-1:0] goack_line,
    output logic                   goack_take,

    input  logic            snoop_done_valid,
    input  akm_snoop_done_t snoop_done,
    output logic            snoop_done_take,

    input  logic                         retry_valid,
    input  logic         [TRACKER_W-1:0] retry_idx,
    input  akm_req_ctl_t                 retry_ctl,
    input  logic                         retry_bias_logged,
    output logic                         retry_allow,
    output logic                         retry_take,

    input  logic                   scrub_valid,
    input  logic [LINE_ADDR_W-1:0] scrub_line,
    input  logic [   TENANT_W-1:0] scrub_tenant,
    output logic                   scrub_take,

    input  logic                      park_valid,
    input  logic         [PARK_W-1:0] park_idx,
    input  akm_req_ctl_t              park_ctl,
    input  logic                      park_bias_logged,
    input  logic                      park_failed,
    output logic                      park_take,

    input  logic                              replay_valid,
    input  logic         [      REPLAY_W-1:0] replay_idx,
    input  akm_req_ctl_t                      replay_ctl,
    input  logic         [     TRACKER_W-1:0] replay_trk,
    input  logic                              replay_bias_logged,
    output logic                              replay_allow,
    output logic                              replay_take,
    input  logic         [REPLAY_COUNT_W-1:0] replay_free_count,

    input  logic          req_valid,
    output logic          req_ready,
    input  akm_line_req_t req,

    input  logic [$clog2(GRANT_DEPTH+1)-1:0] grant_count,
    output logic                             grant_room,

    output logic room_low,

    // Ops in S1 to S5: host ops in each, first passes of new requests in S1
    // to S3, and the set and data-slot use of the op in S1
    input logic [           4:0] host_stages,
    input logic [           2:0] new_stages,
    input logic                  s1_valid,
    input logic [BANK_SET_W-1:0] s1_set,
    input logic                  s1_writer,

    output akm_pipe_op_t s0,
    output akm_payload_t s0_payload
);

  localparam int unsigned GRANT_SUM_W = $clog2(GRANT_DEPTH + 1) + 1;
  localparam int unsigned CROSSBAR_MARGIN = 2;

  logic slot_block;
  logic [2:0] host_inflight;
  logic [1:0] new_inflight;
  logic admit;
  logic admit_request;
  logic park_allow;
  logic park_go;
  logic new_room;
  logic snoop_set_busy;
  logic retry_set_busy;
  logic park_set_busy;
  logic scrub_set_busy;
  logic replay_set_busy;
  logic new_set_busy;
  logic take_goack;
  logic take_snoop;
  logic take_new;

  // Two ops of one set never run back to back, because the compares of the
  // second one are made in S2 while the first is still deciding in S3. A
  // GoAck is the exception: it only unlocks its own filter entry, which no
  // other op can move, and it must never wait because its queue has no
  // credit. It takes the set written just before it from the last-write flops.
  function automatic logic set_busy(input logic [BANK_SET_W-1:0] set);
    return s1_valid && s1_set == set;
  endfunction

  // Room downstream
  assign slot_block = s1_valid && s1_writer;
  assign host_inflight = 3'(host_stages[0]) + 3'(host_stages[1]) + 3'(host_stages[2]) +
      3'(host_stages[3]) + 3'(host_stages[4]);
  assign grant_room = GRANT_SUM_W'(grant_count) + GRANT_SUM_W'(host_inflight) <
      GRANT_SUM_W'(GRANT_DEPTH);
  assign new_inflight = 2'(new_stages[0]) + 2'(new_stages[1]) + 2'(new_stages[2]);

  // Probes may use the reserved replay entries. The crossbar offers only
  // probes while room_low is set, and it sees the flag a cycle late, so it
  // can still load one request after two admissions have brought the queue
  // down to its margin. A parked host request that goes again may not take
  // that margin either, or a loaded request could wait for room that only a
  // flip's wake gives back while the flip's probes wait behind it. So a park
  // entry goes only while room_low is clear, and S1 to S3 count it like a new
  // request. One that is to be answered GO_ERR needs no entry.
  always_comb begin
    logic [REPLAY_COUNT_W:0] needed;
    needed = (REPLAY_COUNT_W + 1)'(new_inflight);
    admit = (REPLAY_COUNT_W + 1)'(replay_free_count) > needed;
    admit_request = (REPLAY_COUNT_W + 1)'(replay_free_count) >
        needed + (REPLAY_COUNT_W + 1)'(REPLAY_PROBE_RESERVE);
    room_low = (REPLAY_COUNT_W + 1)'(replay_free_count) <=
        needed + (REPLAY_COUNT_W + 1)'(REPLAY_PROBE_RESERVE + CROSSBAR_MARGIN);
    if (!is_probe_op(req.op)) begin
      admit = admit_request;
    end
  end

  assign snoop_set_busy = set_busy(bank_set_of(snoop_done.line));
  assign retry_set_busy = set_busy(bank_set_of(retry_ctl.line));
  assign park_set_busy = set_busy(bank_set_of(park_ctl.line));
  assign scrub_set_busy = set_busy(bank_set_of(scrub_line));
  assign replay_set_busy = set_busy(op_set_of(replay_ctl.op, replay_ctl.line));
  assign new_set_busy = set_busy(op_set_of(req.op, req.line));

  // Priorities
  assign take_goack = init_done && goack_valid;
  assign take_snoop = init_done && !goack_valid && snoop_done_valid && !snoop_set_busy;
  assign retry_allow = init_done && !goack_valid && !snoop_done_valid && !slot_block;
  assign retry_take = retry_valid && !retry_set_busy;

  // A scrub uses no data sub-bank, so the slot after a writer is open to it
  assign scrub_take = init_done && !goack_valid && !snoop_done_valid &&
      !(retry_allow && retry_valid) && scrub_valid && !scrub_set_busy;
  assign park_allow = retry_allow && !retry_valid && !scrub_valid;
  assign park_go = park_valid && grant_room && (park_failed || !room_low);
  assign park_take = park_allow && park_go && !park_set_busy;
  assign replay_allow = park_allow && !park_go;
  assign replay_take = replay_valid && !replay_set_busy;
  assign new_room = admit && (grant_room || !is_host_src(req.src));
  assign req_ready = replay_allow && !replay_valid && !new_set_busy && new_room;
  assign take_new = req_valid && req_ready;
  assign goack_take = take_goack;
  assign snoop_done_take = take_snoop;

  // The op
  always_comb begin
    s0 = '0;
    s0_payload = '0;
    if (take_goack) begin
      s0.valid = 1'b1;
      s0.kind = PIPE_GOACK;
      s0.ctl.line = goack_line;
    end else if (take_snoop) begin
      s0.valid = 1'b1;
      s0.kind = PIPE_SNOOP_DONE;
      s0.ctl.line = snoop_done.line;
      s0.snoop_shared = snoop_done.state_shared;
      s0.snoop_dirty = snoop_done.dirty;
      s0_payload.data = snoop_done.data;
    end else if (retry_take) begin
      s0.valid = 1'b1;
      s0.kind = PIPE_REQUEST;
      s0.ctl = retry_ctl;
      s0.fill = 1'b1;
      s0.bias_logged = retry_bias_logged;
      s0.trk = retry_idx;
      s0.writer = 1'b1;
      s0.host = is_host_src(retry_ctl.src);
    end else if (scrub_take) begin
      s0.valid = 1'b1;
      s0.kind = PIPE_SCRUB;
      s0.ctl.line = scrub_line;
      s0.ctl.tenant = scrub_tenant;
    end else if (park_take) begin
      s0.valid = 1'b1;
      s0.kind = PIPE_REQUEST;
      s0.ctl = park_ctl;
      s0.park = 1'b1;
      s0.park_failed = park_failed;
      s0.park_idx = park_idx;
      s0.bias_logged = park_bias_logged;
      s0.writer = 1'b1;
      s0.host = 1'b1;
    end else if (replay_take) begin
      s0.valid = 1'b1;
      s0.kind = PIPE_REQUEST;
      s0.ctl = replay_ctl;
      s0.replay = 1'b1;
      s0.rq_idx = replay_idx;
      s0.bias_logged = replay_bias_logged;
      s0.trk = replay_trk;
      s0.writer = 1'b1;
      s0.host = is_host_src(replay_ctl.src);
    end else if (take_new) begin
      s0.valid = 1'b1;
      s0.kind = PIPE_REQUEST;
      s0.ctl.op = req.op;
      s0.ctl.src = req.src;
      s0.ctl.line = req.line;
      s0.ctl.tenant = req.tenant;
      s0.ctl.tag = req.tag;
      s0.writer = is_writer_op(req.op, req.be);
      s0.host = is_host_src(req.src);
      s0_payload.be = req.be;
      s0_payload.data = req.data;
    end
    s0.set = op_set_of(s0.ctl.op, s0.ctl.line);
  end

endmodule
