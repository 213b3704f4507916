// Host park array: host requests that wait for a bias flip sit here and hold
// no tracker, MSHR, filter way or replay entry. A flip's wake makes every entry
// ready, and ready entries are offered to S0 one per cycle to decide again. An
// entry is freed by its own S3 decision once the request has gone on, and a
// failed flip to host bias marks the entries of its page that logged HOST_BIAS
// to be answered GO_ERR.
module akm_bank_park
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic [PARK_ENTRIES-1:0] valid,

    // S3: a new park, an issued entry that parks again, or one that went on
    input logic                      insert_valid,
    input akm_req_ctl_t              insert_ctl,
    input akm_payload_t              insert_payload,
    input logic                      insert_bias_logged,
    input logic                      keep_valid,
    input logic         [PARK_W-1:0] keep_idx,
    input logic                      keep_bias_logged,
    input logic                      release_valid,
    input logic         [PARK_W-1:0] release_idx,

    input logic              flip_wake,
    input logic              wake_failed,
    input logic              wake_to_device,
    input logic [PAGE_W-1:0] wake_page,

    // S0
    output logic                      offer_valid,
    output logic         [PARK_W-1:0] offer_idx,
    output akm_req_ctl_t              offer_ctl,
    output logic                      offer_bias_logged,
    output logic                      offer_failed,
    input  logic                      offer_take,

    input  logic                      payload_re,
    input  logic         [PARK_W-1:0] payload_raddr,
    output akm_payload_t              payload_rdata
);

  logic free_any;
  logic [PARK_W-1:0] free_idx;
  akm_req_ctl_t ctl[PARK_ENTRIES];
  akm_park_state_e state[PARK_ENTRIES];
  logic [PARK_ENTRIES-1:0] bias_logged;
  logic [PARK_ENTRIES-1:0] failed;
  logic [PARK_ENTRIES-1:0] fail_now;
  logic [PARK_ENTRIES-1:0] ready;
  logic [PARK_W-1:0] pointer;
  logic candidate_valid;
  logic [PARK_W-1:0] candidate_idx;
  logic next_valid;
  logic [PARK_W-1:0] next_idx;
  logic taken;

  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int i = PARK_ENTRIES - 1; i >= 0; i--) begin
      if (!valid[i]) begin
        free_any = 1'b1;
        free_idx = PARK_W'(i);
      end
    end
  end

  // A failed flip to host bias ends every request of its page that logged
  // HOST_BIAS and is not in the pipeline. One that is in the pipeline goes on
  // and asks again if it finds the page device-biased.
  assign taken = offer_valid && offer_take;

  always_comb begin
    for (int i = 0; i < PARK_ENTRIES; i++) begin
      fail_now[i] = flip_wake && wake_failed && !wake_to_device && valid[i] && bias_logged[i] &&
          (state[i] == PARK_WAIT || state[i] == PARK_READY) &&
          !(taken && offer_idx == PARK_W'(i)) && page_of(ctl[i].line) == wake_page;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      bias_logged <= '0;
      failed <= '0;
      pointer <= '0;
      for (int i = 0; i < PARK_ENTRIES; i++) begin
        state[i] <= PARK_IDLE;
      end
    end else begin
      failed <= failed | fail_now;
      if (flip_wake) begin
        for (int i = 0; i < PARK_ENTRIES; i++) begin
          if (state[i] == PARK_WAIT) begin
            state[i] <= PARK_READY;
          end
        end
      end
      if (taken) begin
        state[offer_idx] <= PARK_ISSUED;
        pointer <= offer_idx + 1'b1;
      end
      if (release_valid) begin
        valid[release_idx]  <= 1'b0;
        state[release_idx]  <= PARK_IDLE;
        failed[release_idx] <= 1'b0;
      end
      if (keep_valid) begin
        state[keep_idx] <= flip_wake ? PARK_READY : PARK_WAIT;
        bias_logged[keep_idx] <= keep_bias_logged;
      end
      if (insert_valid) begin
        valid[free_idx] <= 1'b1;
        state[free_idx] <= flip_wake ? PARK_READY : PARK_WAIT;
        bias_logged[free_idx] <= insert_bias_logged;
        failed[free_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert_valid) begin
      ctl[free_idx] <= insert_ctl;
    end
  end

  // The next entry to offer is chosen a cycle ahead, round-robin from the
  // flops, and skips the one offered now so a taken entry is not offered twice
  always_comb begin
    for (int i = 0; i < PARK_ENTRIES; i++) begin
      ready[i] = state[i] == PARK_READY && !(candidate_valid && candidate_idx == PARK_W'(i));
    end
  end

  always_comb begin
    logic upper_found;
    logic [PARK_W-1:0] upper_idx;
    upper_found = 1'b0;
    upper_idx = '0;
    next_valid = 1'b0;
    next_idx = '0;
    for (int i = PARK_ENTRIES - 1; i >= 0; i--) begin
      if (ready[i]) begin
        next_valid = 1'b1;
        next_idx   = PARK_W'(i);
        if (PARK_W'(i) >= pointer) begin
          upper_found = 1'b1;
          upper_idx   = PARK_W'(i);
        end
      end
    end
    if (upper_found) begin
      next_idx = upper_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_valid <= 1'b0;
      candidate_idx   <= '0;
    end else begin
      candidate_valid <= next_valid;
      candidate_idx   <= next_idx;
    end
  end

  assign offer_valid = candidate_valid && state[candidate_idx] == PARK_READY;
  assign offer_idx = candidate_idx;
  assign offer_ctl = ctl[candidate_idx];
  assign offer_bias_logged = bias_logged[candidate_idx];
  assign offer_failed = failed[candidate_idx];

  // WrLine data and byte enables
  akm_ram_1r1w #(
      .WIDTH($bits(akm_payload_t)),
      .DEPTH(PARK_ENTRIES)
  ) u_payload (
      .clk(clk),
      .we(insert_valid),
      .waddr(free_idx),
      .wdata(insert_payload),
      .re(payload_re),
      .raddr(payload_raddr),
      .rdata(payload_rdata)
  );

endmodule
