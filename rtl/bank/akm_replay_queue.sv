// Replay queue: requests that met a busy line or a full resource wait here
// for the event that frees them (their line's tracker freed, any freed
// resource, or the older request on the same line leaving). Requests to one line form a chain
// in arrival order, and a chained entry may issue only behind its
// predecessor, so per-line order survives every replay.
module akm_replay_queue
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [   LINE_ADDR_W-1:0] lookup_line,
    output logic [REPLAY_ENTRIES-1:0] lookup_match,

    output logic [REPLAY_ENTRIES-1:0] valid,
    output logic [REPLAY_ENTRIES-1:0] has_next,
    output logic [REPLAY_ENTRIES-1:0] prev_valid,
    output logic                      free_any,
    output logic [      REPLAY_W-1:0] free_idx,
    output logic [REPLAY_COUNT_W-1:0] free_count,

    input logic                         insert_valid,
    input logic         [ REPLAY_W-1:0] insert_idx,
    input akm_req_ctl_t                 insert_ctl,
    input akm_payload_t                 insert_payload,
    input akm_wait_e                    insert_wait,
    input logic         [TRACKER_W-1:0] insert_trk,
    input logic                         insert_ready,
    input logic                         insert_prev_valid,
    input logic         [ REPLAY_W-1:0] insert_prev_idx,
    input logic                         insert_bias_logged,

    input logic                      requeue_valid,
    input logic      [ REPLAY_W-1:0] requeue_idx,
    input akm_wait_e                 requeue_wait,
    input logic      [TRACKER_W-1:0] requeue_trk,
    input logic                      requeue_ready,
    input logic                      requeue_bias_logged,

    input logic                release_valid,
    input logic [REPLAY_W-1:0] release_idx,

    input logic                 trk_event_valid,
    input logic [TRACKER_W-1:0] trk_event_idx,
    input logic                 resource_event,
    input logic                 flip_wake,

    input  logic                         pick_allow,
    input  logic                         pick_allow_host,
    output logic                         pick_valid,
    output logic         [ REPLAY_W-1:0] pick_idx,
    output akm_req_ctl_t                 pick_ctl,
    output logic         [TRACKER_W-1:0] pick_trk,
    output logic                         pick_bias_logged,
    input  logic                         pick_take,

    input logic [REPLAY_ENTRIES-1:0] pick_sleep,

    input  logic                        payload_re,
    input  logic         [REPLAY_W-1:0] payload_raddr,
    output akm_payload_t                payload_rdata
);

  akm_req_ctl_t ctl[REPLAY_ENTRIES];
  akm_rq_state_e state[REPLAY_ENTRIES];
  akm_wait_e wait_kind[REPLAY_ENTRIES];
  logic [TRACKER_W-1:0] wait_trk[REPLAY_ENTRIES];
  logic [REPLAY_W-1:0] prev_idx[REPLAY_ENTRIES];
  logic [REPLAY_ENTRIES-1:0] woken;
  logic [REPLAY_ENTRIES-1:0] bias_logged;
  logic [REPLAY_ENTRIES-1:0] eligible;
  logic [REPLAY_W-1:0] pick_pointer;
  logic insert_woken;
  logic requeue_woken;

  // Line compare. A probe never joins or ends a chain, because a chain whose
  // head is parked waits for a flip's wake, and that needs the probe engine.
  always_comb begin
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      lookup_match[i] = valid[i] && !is_probe_op(ctl[i].op) && ctl[i].line == lookup_line;
    end
  end

  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int i = REPLAY_ENTRIES - 1; i >= 0; i--) begin
      if (!valid[i]) begin
        free_any = 1'b1;
        free_idx = REPLAY_W'(i);
      end
    end
  end

  // Free entries counted as they come and go, which S0 reads for admission
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= REPLAY_COUNT_W'(REPLAY_ENTRIES);
    end else if (insert_valid && !release_valid) begin
      free_count <= free_count - 1'b1;
    end else if (release_valid && !insert_valid) begin
      free_count <= free_count + 1'b1;
    end
  end

  // Wake-up events
  function automatic logic event_hits(input akm_wait_e kind, input logic [TRACKER_W-1:0] trk);
    return (kind == WAIT_RESOURCE && resource_event) ||
        (kind == WAIT_TRACKER && trk_event_valid && trk_event_idx == trk) ||
        (kind == WAIT_FLIP && flip_wake);
  endfunction

  always_comb begin
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      woken[i] = state[i] == RQ_WAIT && event_hits(wait_kind[i], wait_trk[i]);
    end
  end

  assign insert_woken  = insert_ready || event_hits(insert_wait, insert_trk);
  assign requeue_woken = requeue_ready || event_hits(requeue_wait, requeue_trk);

  // A chained entry goes once its predecessor is in the pipeline or gone
  always_comb begin
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      logic chain_ok;
      chain_ok = !prev_valid[i] || state[prev_idx[i]] == RQ_ISSUED;
      eligible[i] = (state[i] == RQ_READY ||
                     (state[i] == RQ_WAIT && wait_kind[i] == WAIT_PREVIOUS)) && chain_ok &&
          (pick_allow_host || !is_host_src(ctl[i].src)) && !pick_sleep[i];
    end
  end

  always_comb begin
    logic upper_found;
    logic lower_found;
    logic [REPLAY_W-1:0] upper_idx;
    logic [REPLAY_W-1:0] lower_idx;
    upper_found = 1'b0;
    lower_found = 1'b0;
    upper_idx   = '0;
    lower_idx   = '0;
    for (int i = REPLAY_ENTRIES - 1; i >= 0; i--) begin
      if (eligible[i]) begin
        lower_found = 1'b1;
        lower_idx   = REPLAY_W'(i);
        if (REPLAY_W'(i) >= pick_pointer) begin
          upper_found = 1'b1;
          upper_idx   = REPLAY_W'(i);
        end
      end
    end
    pick_valid = lower_found && pick_allow;
    pick_idx   = upper_found ? upper_idx : lower_idx;
  end

  assign pick_ctl = ctl[pick_idx];
  assign pick_trk = wait_trk[pick_idx];
  assign pick_bias_logged = bias_logged[pick_idx];

  // Entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      has_next <= '0;
      prev_valid <= '0;
      bias_logged <= '0;
      pick_pointer <= '0;
      for (int i = 0; i < REPLAY_ENTRIES; i++) begin
        state[i] <= RQ_IDLE;
        wait_kind[i] <= WAIT_RESOURCE;
        wait_trk[i] <= '0;
        prev_idx[i] <= '0;
      end
    end else begin
      for (int i = 0; i < REPLAY_ENTRIES; i++) begin
        if (woken[i]) begin
          state[i] <= RQ_READY;
        end
      end
      if (pick_valid && pick_take) begin
        state[pick_idx] <= RQ_ISSUED;
        pick_pointer <= (pick_idx == REPLAY_W'(REPLAY_ENTRIES - 1)) ? '0 : pick_idx + 1'b1;
      end
      if (release_valid) begin
        valid[release_idx] <= 1'b0;
        state[release_idx] <= RQ_IDLE;
        has_next[release_idx] <= 1'b0;
        prev_valid[release_idx] <= 1'b0;
        for (int i = 0; i < REPLAY_ENTRIES; i++) begin
          if (prev_valid[i] && prev_idx[i] == release_idx) begin
            prev_valid[i] <= 1'b0;
          end
        end
      end
      if (requeue_valid) begin
        state[requeue_idx] <= requeue_woken ? RQ_READY : RQ_WAIT;
        wait_kind[requeue_idx] <= requeue_wait;
        wait_trk[requeue_idx] <= requeue_trk;
        bias_logged[requeue_idx] <= requeue_bias_logged;
      end
      if (insert_valid) begin
        valid[insert_idx] <= 1'b1;
        state[insert_idx] <= insert_woken ? RQ_READY : RQ_WAIT;
        wait_kind[insert_idx] <= insert_wait;
        wait_trk[insert_idx] <= insert_trk;
        has_next[insert_idx] <= 1'b0;
        prev_valid[insert_idx] <= insert_prev_valid;
        prev_idx[insert_idx] <= insert_prev_idx;
        bias_logged[insert_idx] <= insert_bias_logged;
        if (insert_prev_valid) begin
          has_next[insert_prev_idx] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert_valid) begin
      ctl[insert_idx] <= insert_ctl;
    end
  end

  // Payload
  akm_ram_1r1w #(
      .WIDTH($bits(akm_payload_t)),
      .DEPTH(REPLAY_ENTRIES)
  ) u_payload (
      .clk(clk),
      .we(insert_valid),
      .waddr(insert_idx),
      .wdata(insert_payload),
      .re(payload_re),
      .raddr(payload_raddr),
      .rdata(payload_rdata)
  );

endmodule
