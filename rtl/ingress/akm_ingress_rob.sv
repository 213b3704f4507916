// Read reorder buffer of one device port.
// Each bank returns into its own 1R1W data array, so the four banks can fill
// one port in the same cycle. Slots of one AXI ID are linked in request order
// and only the head of each list may leave. A round-robin pick over the heads
// whose data has arrived feeds a three-stage release path (pick, array read,
// output queue) that sends one beat per cycle on R.
module akm_ingress_rob
  import akm_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Slot reservation
    output logic [NUM_BANKS-1:0]                 free_any,
    output logic [NUM_BANKS-1:0][ROB_SLOT_W-1:0] free_slot,
    input  logic                                 reserve,
    input  logic [   BANK_W-1:0]                 reserve_bank,
    input  logic [ AXI_ID_W-1:0]                 reserve_id,
    input  logic                                 reserve_last,
    input  logic                                 reserve_decerr,
    // Bank returns
    input  logic [NUM_BANKS-1:0]                 fill_valid,
    input  logic [NUM_BANKS-1:0][ROB_SLOT_W-1:0] fill_slot,
    input  logic [NUM_BANKS-1:0]                 fill_err,
    input  logic [NUM_BANKS-1:0][    DATA_W-1:0] fill_data,
    // Read data channel
    output logic                                 r_valid,
    input  logic                                 r_ready,
    output logic [ AXI_ID_W-1:0]                 r_id,
    output logic [   DATA_W-1:0]                 r_data,
    output logic [          1:0]                 r_resp,
    output logic                                 r_last
);

  localparam int unsigned SLOTS = NUM_BANKS * ROB_SLOTS;
  localparam int unsigned SLOT_W = BANK_W + ROB_SLOT_W;
  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUT_W = AXI_ID_W + DATA_W + 2 + 1;

  // Slot state
  logic [SLOTS-1:0] used;
  logic [SLOTS-1:0] arrived;
  logic [SLOTS-1:0] head;
  logic [SLOTS-1:0] tail;
  logic [SLOTS-1:0] slot_last;
  logic [SLOTS-1:0] slot_err;
  logic [SLOTS-1:0] slot_zero;
  logic [SLOT_W-1:0] slot_next[SLOTS];
  logic [AXI_ID_W-1:0] slot_id[SLOTS];

  // Per-ID list ends
  logic [NUM_IDS-1:0] id_busy;
  logic [SLOT_W-1:0] id_tail[NUM_IDS];

  logic [SLOT_W-1:0] new_slot;
  logic [SLOTS-1:0] new_onehot;
  logic link;
  logic [SLOT_W-1:0] old_tail;
  logic [SLOTS-1:0] old_tail_onehot;
  logic [SLOTS-1:0] fill_onehot;
  logic [SLOTS-1:0] fill_err_onehot;

  logic [SLOTS-1:0] ready_heads;
  logic pick_found;
  logic [SLOT_W-1:0] pick_slot;
  logic [SLOT_W-1:0] pick_pointer;
  logic pick;
  logic [SLOTS-1:0] pick_onehot;
  logic pick_is_tail;
  logic [AXI_ID_W-1:0] pick_id;
  logic [SLOTS-1:0] promote_onehot;
  logic pick_empties_reserve_id;

  logic p_valid;
  logic [SLOT_W-1:0] p_slot;
  logic [AXI_ID_W-1:0] p_id;
  logic p_last;
  logic p_err;
  logic p_zero;
  logic d_valid;
  logic [BANK_W-1:0] d_bank;
  logic [AXI_ID_W-1:0] d_id;
  logic d_last;
  logic d_err;
  logic d_zero;
  logic [DATA_W-1:0] array_rdata[NUM_BANKS];
  logic [DATA_W-1:0] d_data;
  logic [1:0] d_resp;

  // Only the checker reads it, because the pick always leaves room
  // verilator lint_off UNUSEDSIGNAL
  logic out_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic [OUT_COUNT_W-1:0] out_count;
  logic r_fire;
  logic space_ok;

  // First free slot of every bank array
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_free
    always_comb begin
      free_any[b]  = 1'b0;
      free_slot[b] = '0;
      for (int i = int'(ROB_SLOTS) - 1; i >= 0; i--) begin
        if (!used[b*ROB_SLOTS+i]) begin
          free_any[b]  = 1'b1;
          free_slot[b] = ROB_SLOT_W'(i);
        end
      end
    end
  end

  // Reservation and list append
  assign new_slot = {reserve_bank, free_slot[reserve_bank]};
  assign new_onehot = reserve ? (SLOTS'(1) << new_slot) : '0;
  assign old_tail = id_tail[reserve_id];
  assign pick_empties_reserve_id = pick && pick_is_tail && (pick_id == reserve_id);
  assign link = reserve && id_busy[reserve_id] && !pick_empties_reserve_id;
  assign old_tail_onehot = link ? (SLOTS'(1) << old_tail) : '0;

  // Bank returns
  always_comb begin
    fill_onehot = '0;
    fill_err_onehot = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (fill_valid[b]) begin
        fill_onehot[{BANK_W'(b), fill_slot[b]}] = 1'b1;
        fill_err_onehot[{BANK_W'(b), fill_slot[b]}] = fill_err[b];
      end
    end
  end

  // Release pick over list heads with data
  assign ready_heads = head & arrived;

  akm_ingress_pick #(
      .N(SLOTS)
  ) u_pick (
      .candidates(ready_heads),
      .pointer(pick_pointer),
      .found(pick_found),
      .index(pick_slot)
  );

  assign r_fire = r_valid && r_ready;
  assign space_ok = (32'(out_count) + 32'(p_valid) + 32'(d_valid)) < (OUT_DEPTH + 32'(r_fire));
  assign pick = pick_found && space_ok;
  assign pick_onehot = pick ? (SLOTS'(1) << pick_slot) : '0;
  assign pick_is_tail = tail[pick_slot];
  assign pick_id = slot_id[pick_slot];
  assign promote_onehot = (pick && !pick_is_tail) ? (SLOTS'(1) << slot_next[pick_slot]) : '0;

  // Slot flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
      arrived <= '0;
      head <= '0;
      tail <= '0;
      id_busy <= '0;
      pick_pointer <= '0;
    end else begin
      used <= (used & ~pick_onehot) | new_onehot;
      arrived <= (arrived & ~pick_onehot) | fill_onehot | (reserve_decerr ? new_onehot : '0);
      head <= (head & ~pick_onehot) | promote_onehot | (link ? '0 : new_onehot);
      tail <= (tail & ~pick_onehot & ~old_tail_onehot) | new_onehot;
      if (pick) begin
        pick_pointer <= pick_slot + 1'b1;
        if (pick_is_tail) begin
          id_busy[pick_id] <= 1'b0;
        end
      end
      if (reserve) begin
        id_busy[reserve_id] <= 1'b1;
      end
    end
  end

  // Slot contents, qualified by the flags above
  always_ff @(posedge clk) begin
    slot_err <= (slot_err & ~new_onehot & ~fill_onehot) | fill_err_onehot;
    if (reserve) begin
      slot_id[new_slot]   <= reserve_id;
      slot_last[new_slot] <= reserve_last;
      slot_zero[new_slot] <= reserve_decerr;
      id_tail[reserve_id] <= new_slot;
    end
    if (link) begin
      slot_next[old_tail] <= new_slot;
    end
  end

  // Pick stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid <= 1'b0;
    end else begin
      p_valid <= pick;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      p_slot <= pick_slot;
      p_id   <= pick_id;
      p_last <= slot_last[pick_slot];
      p_err  <= slot_err[pick_slot];
      p_zero <= slot_zero[pick_slot];
    end
  end

  // Data arrays, one per bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_array
    akm_ram_1r1w #(
        .WIDTH(DATA_W),
        .DEPTH(ROB_SLOTS)
    ) u_array (
        .clk(clk),
        .we(fill_valid[b]),
        .waddr(fill_slot[b]),
        .wdata(fill_data[b]),
        .re(p_valid && (p_slot[SLOT_W-1-:BANK_W] == BANK_W'(b))),
        .raddr(p_slot[ROB_SLOT_W-1:0]),
        .rdata(array_rdata[b])
    );
  end

  // Array read stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= p_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p_valid) begin
      d_bank <= p_slot[SLOT_W-1-:BANK_W];
      d_id   <= p_id;
      d_last <= p_last;
      d_err  <= p_err;
      d_zero <= p_zero;
    end
  end

  assign d_data = d_zero ? '0 : array_rdata[d_bank];

  always_comb begin
    if (d_zero) begin
      d_resp = AXI_RESP_DECERR;
    end else if (d_err) begin
      d_resp = AXI_RESP_SLVERR;
    end else begin
      d_resp = AXI_RESP_OKAY;
    end
  end

  // Output queue, sized so that the pick never overruns it
  akm_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(d_valid),
      .push_ready(out_push_ready),
      .push_data({d_id, d_data, d_resp, d_last}),
      .pop_valid(r_valid),
      .pop_ready(r_ready),
      .pop_data({r_id, r_data, r_resp, r_last}),
      .count(out_count)
  );

endmodule
