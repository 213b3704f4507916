// Snoops of the four banks onto tx_snp of one host port, and their answers.
// A snoop leaves only with a tx_snp credit and a free tracker entry, which then
// takes the RspI/RspS and, after a dirty response, the SNOOP data beat. The two
// may arrive in either order. A finished entry is queued for the bank and is
// freed once the top has delivered its snoop_done.
module akm_host_snoop
  import akm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         [NUM_BANKS-1:0] snoop_valid,
    input  akm_d2h_snp_t [NUM_BANKS-1:0] snoop,
    output logic         [NUM_BANKS-1:0] snoop_pop,

    input  logic                   snp_credit_in,
    output logic                   tx_snp_valid,
    output logic                   tx_snp_opcode,
    output logic [LINE_ADDR_W-1:0] tx_snp_line,
    output logic                   credit_fault,

    input  logic                   rsp_valid,
    input  logic                   rsp_shared,
    input  logic                   rsp_dirty,
    input  logic [LINE_ADDR_W-1:0] rsp_line,
    output logic                   rsp_fault,

    input  logic                   sdat_valid,
    input  logic [LINE_ADDR_W-1:0] sdat_line,
    input  logic [     DATA_W-1:0] sdat_data,
    output logic                   sdat_fault,

    output logic            done_valid,
    output akm_snoop_done_t done,
    input  logic            done_taken
);

  localparam int unsigned SNOOP_SLOTS = 16;
  localparam int unsigned SNOOP_INDEX_W = $clog2(SNOOP_SLOTS);
  localparam logic [HOST_CREDIT_W-1:0] CREDIT_MAX = '1;

  typedef logic [SNOOP_INDEX_W-1:0] snoop_index_t;

  logic [HOST_CREDIT_W-1:0] snp_credits;

  // Tracker
  logic [SNOOP_SLOTS-1:0] entry_valid;
  logic [SNOOP_SLOTS-1:0] entry_inv;
  logic [SNOOP_SLOTS-1:0] entry_rsp;
  logic [SNOOP_SLOTS-1:0] entry_shared;
  logic [SNOOP_SLOTS-1:0] entry_dirty;
  logic [SNOOP_SLOTS-1:0] entry_data;
  logic [SNOOP_SLOTS-1:0] entry_done;
  logic [LINE_ADDR_W-1:0] entry_line[SNOOP_SLOTS];
  logic free_found;
  snoop_index_t free_slot;

  // Send
  logic [NUM_BANKS-1:0] send_ready;
  logic [BANK_W-1:0] send_bank;
  logic send;
  akm_d2h_snp_t send_snoop;

  // Answers
  logic [SNOOP_SLOTS-1:0] rsp_match;
  logic [SNOOP_SLOTS-1:0] sdat_match;
  logic rsp_hit;
  logic sdat_hit;
  snoop_index_t rsp_slot;
  snoop_index_t sdat_slot;
  logic same_slot;
  logic rsp_completes;
  logic sdat_completes;

  // Delivery
  logic [1:0] finished_valid;
  snoop_index_t finished_slot[2];
  logic [1:0] finished_pop;
  logic [1:0] finished_push_ready;
  logic [SNOOP_INDEX_W:0] finished_count[2];
  logic [1:0] finished_grant;
  logic finished_any;
  logic [0:0] finished_pick;
  logic fetch;
  logic stage_valid;
  snoop_index_t stage_slot;
  logic [DATA_W-1:0] stage_data;

  // Send choice
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_ready
    assign send_ready[b] = snoop_valid[b] && (snp_credits != '0) && free_found;
  end

  akm_rr_arb #(
      .N(NUM_BANKS)
  ) u_send_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(send_ready),
      .advance(1'b1),
      .grant(snoop_pop),
      .grant_idx(send_bank),
      .grant_valid(send)
  );

  assign send_snoop = snoop[send_bank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_snp_valid  <= 1'b0;
      tx_snp_opcode <= 1'b0;
      tx_snp_line   <= '0;
    end else begin
      tx_snp_valid <= send;
      if (send) begin
        tx_snp_opcode <= send_snoop.opcode;
        tx_snp_line   <= send_snoop.line;
      end
    end
  end

  // Credits from the host
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_credits <= '0;
    end else if (snp_credit_in && !(snp_credits == CREDIT_MAX && !send)) begin
      snp_credits <= snp_credits + 1'b1 - HOST_CREDIT_W'(send);
    end else begin
      snp_credits <= snp_credits - HOST_CREDIT_W'(send);
    end
  end

  assign credit_fault = snp_credit_in && (snp_credits == CREDIT_MAX) && !send;

  // Lowest free tracker entry
  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int i = SNOOP_SLOTS - 1; i >= 0; i--) begin
      if (!entry_valid[i]) begin
        free_found = 1'b1;
        free_slot  = snoop_index_t'(i);
      end
    end
  end

  // Lookups of the response and the data beat
  always_comb begin
    rsp_slot  = '0;
    sdat_slot = '0;
    for (int i = 0; i < SNOOP_SLOTS; i++) begin
      rsp_match[i] = entry_valid[i] && !entry_done[i] && !entry_rsp[i]
          && (entry_line[i] == rsp_line);
      sdat_match[i] = entry_valid[i] && !entry_done[i] && !entry_data[i]
          && (entry_line[i] == sdat_line);
      if (rsp_match[i]) begin
        rsp_slot = snoop_index_t'(i);
      end
      if (sdat_match[i]) begin
        sdat_slot = snoop_index_t'(i);
      end
    end
  end

  assign rsp_hit = rsp_valid && (rsp_match != '0);
  assign sdat_hit = sdat_valid && (sdat_match != '0);
  assign same_slot = rsp_hit && sdat_hit && (rsp_slot == sdat_slot);

  // A clean response finishes its entry at once, a dirty one once the data is
  // in. Data that came with or before a clean response is dropped, because the
  // host said the line was clean.
  assign rsp_completes = rsp_hit && (!rsp_dirty || entry_data[rsp_slot] || same_slot);
  assign sdat_completes = sdat_hit && !same_slot && entry_rsp[sdat_slot];

  assign rsp_fault = rsp_valid
      && (!rsp_hit
          || (rsp_shared && entry_inv[rsp_slot])
          || (!rsp_dirty && entry_data[rsp_slot]));
  assign sdat_fault = sdat_valid && (!sdat_hit || (same_slot && !rsp_dirty));

  akm_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(SNOOP_SLOTS)
  ) u_data_ram (
      .clk(clk),
      .we(sdat_hit),
      .waddr(sdat_slot),
      .wdata(sdat_data),
      .re(fetch),
      .raddr(finished_slot[finished_pick]),
      .rdata(stage_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_rsp   <= '0;
      entry_data  <= '0;
      entry_done  <= '0;
    end else begin
      if (done_taken) begin
        entry_valid[stage_slot] <= 1'b0;
        entry_done[stage_slot]  <= 1'b0;
      end
      if (rsp_hit) begin
        entry_rsp[rsp_slot] <= 1'b1;
      end
      if (sdat_hit) begin
        entry_data[sdat_slot] <= 1'b1;
      end
      if (rsp_completes) begin
        entry_done[rsp_slot] <= 1'b1;
      end
      if (sdat_completes) begin
        entry_done[sdat_slot] <= 1'b1;
      end
      if (send) begin
        entry_valid[free_slot] <= 1'b1;
        entry_rsp[free_slot]   <= 1'b0;
        entry_data[free_slot]  <= 1'b0;
        entry_done[free_slot]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_hit) begin
      entry_shared[rsp_slot] <= rsp_shared;
      entry_dirty[rsp_slot]  <= rsp_dirty;
    end
    if (send) begin
      entry_inv[free_slot]  <= (send_snoop.opcode == DSNP_INV);
      entry_line[free_slot] <= send_snoop.line;
    end
  end

  // Finished entries. A response and a data beat can finish two entries in
  // one cycle, so each has its own queue.
  akm_fifo #(
      .WIDTH(SNOOP_INDEX_W),
      .DEPTH(SNOOP_SLOTS)
  ) u_rsp_finished (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(rsp_completes),
      .push_ready(finished_push_ready[0]),
      .push_data(rsp_slot),
      .pop_valid(finished_valid[0]),
      .pop_ready(finished_pop[0]),
      .pop_data(finished_slot[0]),
      .count(finished_count[0])
  );

  akm_fifo #(
      .WIDTH(SNOOP_INDEX_W),
      .DEPTH(SNOOP_SLOTS)
  ) u_sdat_finished (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(sdat_completes),
      .push_ready(finished_push_ready[1]),
      .push_data(sdat_slot),
      .pop_valid(finished_valid[1]),
      .pop_ready(finished_pop[1]),
      .pop_data(finished_slot[1]),
      .count(finished_count[1])
  );

  // Delivery stage, fed round-robin from the two queues
  assign fetch = finished_any && (!stage_valid || done_taken);

  akm_rr_arb #(
      .N(2)
  ) u_finished_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(finished_valid),
      .advance(fetch),
      .grant(finished_grant),
      .grant_idx(finished_pick),
      .grant_valid(finished_any)
  );

  assign finished_pop = fetch ? finished_grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_slot  <= '0;
    end else begin
      if (fetch) begin
        stage_valid <= 1'b1;
        stage_slot  <= finished_slot[finished_pick];
      end else if (done_taken) begin
        stage_valid <= 1'b0;
      end
    end
  end

  assign done_valid = stage_valid;

  always_comb begin
    done.state_shared = entry_shared[stage_slot];
    done.dirty = entry_dirty[stage_slot];
    done.line = entry_line[stage_slot];
    done.data = entry_dirty[stage_slot] ? stage_data : '0;
  end

endmodule
