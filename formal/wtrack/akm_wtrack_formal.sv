// Formal harness for akm_ingress_wtrack: B order, response and delivery per AXI ID.
// One burst is tracked, the n-th burst of one ID since reset, n and the ID chosen freely.
// Its B must be the n-th B of that ID, must follow its last beat, must
// carry its worst response, and must leave within a bounded number of cycles.
module akm_wtrack_formal
  import akm_pkg::*;
#(
    parameter int unsigned FORMAL_IDS = 4,
    parameter int unsigned MAX_BEATS = 4,
    parameter int unsigned MAX_OUTSTANDING = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                alloc,
    input logic [ AXI_ID_W-1:0]                alloc_id,
    input logic [  AXI_LEN_W:0]                alloc_beats,
    input logic                                alloc_decerr,
    input logic                                beat_drop,
    input logic [WR_SLOT_W-1:0]                beat_drop_slot,
    input logic [NUM_BANKS-1:0]                ack_valid,
    input logic [NUM_BANKS-1:0][WR_SLOT_W-1:0] ack_slot,
    input logic [NUM_BANKS-1:0]                ack_err,
    input logic                                b_ready,
    input logic [ AXI_ID_W-1:0]                tracked_id,
    input logic [          4:0]                tracked_order
);

  localparam int unsigned BEATS_W = AXI_LEN_W + 1;
  localparam int unsigned OWED_W = $clog2(MAX_BEATS + 1);
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned WAIT_LIMIT = MAX_OUTSTANDING + OUT_DEPTH + 1;

  logic free_any;
  logic [WR_SLOT_W-1:0] free_slot;
  logic b_valid;
  logic [AXI_ID_W-1:0] b_id;
  logic [1:0] b_resp;

  akm_ingress_wtrack u_wtrack (
      .clk(clk),
      .rst_n(rst_n),
      .free_any(free_any),
      .free_slot(free_slot),
      .alloc(alloc),
      .alloc_id(alloc_id),
      .alloc_beats(alloc_beats),
      .alloc_decerr(alloc_decerr),
      .beat_drop(beat_drop),
      .beat_drop_slot(beat_drop_slot),
      .ack_valid(ack_valid),
      .ack_slot(ack_slot),
      .ack_err(ack_err),
      .b_valid(b_valid),
      .b_ready(b_ready),
      .b_id(b_id),
      .b_resp(b_resp)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Choice of the tracked burst, held for the whole run
  logic [AXI_ID_W-1:0] tracked_id_held;
  logic [4:0] tracked_order_held;

  always_ff @(posedge clk) begin
    tracked_id_held <= tracked_id;
    tracked_order_held <= tracked_order;
  end

  always_comb begin
    if (started) begin
      assume (tracked_id == tracked_id_held);
      assume (tracked_order == tracked_order_held);
    end
  end

  // Beats owed per slot, as the burst splitter and the banks see them
  logic b_fire;
  logic [OWED_W-1:0] owed[WR_SLOTS];
  logic [OWED_W:0] done_beats[WR_SLOTS];
  logic [WR_SLOTS-1:0] slot_err;
  logic [COUNT_W-1:0] outstanding;

  assign b_fire = b_valid && b_ready;

  always_comb begin
    for (int w = 0; w < WR_SLOTS; w++) begin
      done_beats[w] = '0;
      slot_err[w]   = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ack_valid[b] && (ack_slot[b] == WR_SLOT_W'(w))) begin
          done_beats[w] = done_beats[w] + 1'b1;
          slot_err[w]   = slot_err[w] || ack_err[b];
        end
      end
      if (beat_drop && (beat_drop_slot == WR_SLOT_W'(w))) begin
        done_beats[w] = done_beats[w] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WR_SLOTS; w++) begin
        owed[w] <= '0;
      end
      outstanding <= '0;
    end else begin
      for (int w = 0; w < WR_SLOTS; w++) begin
        if (alloc && (free_slot == WR_SLOT_W'(w))) begin
          owed[w] <= OWED_W'(alloc_beats);
        end else begin
          owed[w] <= owed[w] - OWED_W'(done_beats[w]);
        end
      end
      outstanding <= outstanding + COUNT_W'(alloc) - COUNT_W'(b_fire);
    end
  end

  // Source behaviour: few IDs, short bursts, a bounded number in flight, and
  // no acknowledgement beyond the beats owed. With few bursts in flight only
  // the lowest slots are used, and saying so up front speeds up the solver.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      assume (!ack_valid[b] || (32'(ack_slot[b]) < MAX_OUTSTANDING));
    end
    assume (!beat_drop || (32'(beat_drop_slot) < MAX_OUTSTANDING));
    assume (32'(alloc_id) < FORMAL_IDS);
    assume (32'(tracked_id) < FORMAL_IDS);
    assume (!alloc || ((alloc_beats != '0) && (32'(alloc_beats) <= MAX_BEATS)));
    if (rst_n) begin
      assume (!alloc || (free_any && (32'(outstanding) < MAX_OUTSTANDING)));
      for (int w = 0; w < WR_SLOTS; w++) begin
        assume (32'(done_beats[w]) <= 32'(owed[w]));
      end
    end
  end

  // Tracked burst
  // The slot may be handed out again once the B is queued, so the tracked
  // burst follows its slot only until its last beat is in.
  logic [COUNT_W-1:0] alloc_count;
  logic [COUNT_W-1:0] b_count;
  logic tracked_alloc;
  logic tracked_live;
  logic [WR_SLOT_W-1:0] tracked_slot;
  logic [OWED_W-1:0] tracked_owed;
  logic [1:0] tracked_resp;
  logic tracked_b;
  logic tracked_due;
  logic tracked_due_before;
  logic [3:0] wait_cycles;

  assign tracked_alloc = alloc && (alloc_id == tracked_id) && (alloc_count == tracked_order);
  assign tracked_b = b_fire && (b_id == tracked_id) && (b_count == tracked_order);
  assign tracked_due = tracked_live && (tracked_owed == '0) && (b_count == tracked_order);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_count <= '0;
      b_count <= '0;
      tracked_live <= 1'b0;
      tracked_slot <= '0;
      tracked_owed <= '0;
      tracked_resp <= AXI_RESP_OKAY;
      tracked_due_before <= 1'b0;
      wait_cycles <= '0;
    end else begin
      tracked_due_before <= tracked_due && !tracked_b;
      if (alloc && (alloc_id == tracked_id)) begin
        alloc_count <= alloc_count + 1'b1;
      end
      if (b_fire && (b_id == tracked_id)) begin
        b_count <= b_count + 1'b1;
      end

      if (tracked_alloc) begin
        tracked_live <= 1'b1;
        tracked_slot <= free_slot;
        tracked_owed <= OWED_W'(alloc_beats);
        tracked_resp <= alloc_decerr ? AXI_RESP_DECERR : AXI_RESP_OKAY;
      end else if (tracked_live && (tracked_owed != '0)) begin
        tracked_owed <= tracked_owed - OWED_W'(done_beats[tracked_slot]);
        if (slot_err[tracked_slot] && (tracked_resp == AXI_RESP_OKAY)) begin
          tracked_resp <= AXI_RESP_SLVERR;
        end
      end
      if (tracked_b) begin
        tracked_live <= 1'b0;
      end

      if (!tracked_due || tracked_b) begin
        wait_cycles <= '0;
      end else if (b_ready) begin
        wait_cycles <= wait_cycles + 1'b1;
      end
    end
  end

  // Counters stay in range over the proof depth
  always_comb begin
    if (rst_n) begin
      assume (alloc_count != '1);
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      alloc_free_slot : assert (!alloc || (owed[free_slot] == '0));
      alloc_lowest_slot : assert (!alloc || (32'(free_slot) < MAX_OUTSTANDING));
      b_has_burst : assert (!(b_fire && (b_id == tracked_id)) || (b_count < alloc_count));
      b_in_order : assert (!tracked_b || tracked_due);
      b_resp_matches : assert (!tracked_b || (b_resp == tracked_resp));
      b_not_idle : assert (!(tracked_due && tracked_due_before) || b_valid);
      b_within_bound : assert (32'(wait_cycles) < WAIT_LIMIT);
    end
  end

endmodule
