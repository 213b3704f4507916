// Checker bound to every akm_ingress_wtrack.
module akm_ingress_wtrack_chk
  import akm_pkg::*;
#(
    localparam int unsigned BEATS_W = AXI_LEN_W + 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                free_any,
    input logic [WR_SLOT_W-1:0]                free_slot,
    input logic                                alloc,
    input logic [ AXI_ID_W-1:0]                alloc_id,
    input logic                                beat_drop,
    input logic [WR_SLOT_W-1:0]                beat_drop_slot,
    input logic [NUM_BANKS-1:0]                ack_valid,
    input logic [NUM_BANKS-1:0][WR_SLOT_W-1:0] ack_slot,
    input logic [ WR_SLOTS-1:0]                used,
    input logic [  BEATS_W-1:0]                remaining     [WR_SLOTS],
    input logic                                pick,
    input logic [WR_SLOT_W-1:0]                pick_slot,
    input logic [ AXI_ID_W-1:0]                pick_id
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;

  logic [WR_SLOT_W-1:0] order[NUM_IDS][$];
  logic [WR_SLOT_W-1:0] expected_slot;
  logic expected_any;

  alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_any)
  else $error("%m: write slot taken with none free");

  alloc_once :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !used[free_slot])
  else $error("%m: write slot %0d taken twice", free_slot);

  // Acknowledgements never exceed the beats still owed
  for (genvar w = 0; w < WR_SLOTS; w++) begin : g_slot
    int unsigned done_beats;

    always_comb begin
      done_beats = 0;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (ack_valid[b] && (ack_slot[b] == WR_SLOT_W'(w))) begin
          done_beats++;
        end
      end
      if (beat_drop && (beat_drop_slot == WR_SLOT_W'(w))) begin
        done_beats++;
      end
    end

    no_extra_ack :
    assert property (@(posedge clk) disable iff (!rst_n)
        done_beats != 0 |-> used[w] && (done_beats <= 32'(remaining[w])))
    else $error("%m: %0d beats done for slot %0d that owes %0d", done_beats, w, remaining[w]);
  end

  // Response order per ID
  always_comb begin
    expected_any  = (order[pick_id].size() != 0);
    expected_slot = expected_any ? order[pick_id][0] : '0;
  end

  response_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick |-> expected_any && (pick_slot == expected_slot))
  else $error("%m: ID %0d answered slot %0d ahead of slot %0d", pick_id, pick_slot, expected_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < int'(NUM_IDS); i++) begin
        order[i].delete();
      end
    end else begin
      if (pick && expected_any) begin
        void'(order[pick_id].pop_front());
      end
      if (alloc) begin
        order[alloc_id].push_back(free_slot);
      end
    end
  end

endmodule

bind akm_ingress_wtrack akm_ingress_wtrack_chk u_akm_ingress_wtrack_chk (
    .clk(clk),
    .rst_n(rst_n),
    .free_any(free_any),
    .free_slot(free_slot),
    .alloc(alloc),
    .alloc_id(alloc_id),
    .beat_drop(beat_drop),
    .beat_drop_slot(beat_drop_slot),
    .ack_valid(ack_valid),
    .ack_slot(ack_slot),
    .used(used),
    .remaining(remaining),
    .pick(pick),
    .pick_slot(pick_slot),
    .pick_id(pick_id)
);
