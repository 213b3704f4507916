// Checker bound to every akm_ingress_rob.
module akm_ingress_rob_chk
  import akm_pkg::*;
#(
    localparam int unsigned SLOTS  = NUM_BANKS * ROB_SLOTS,
    localparam int unsigned SLOT_W = BANK_W + ROB_SLOT_W
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [NUM_BANKS-1:0]                 free_any,
    input logic                                 reserve,
    input logic [   BANK_W-1:0]                 reserve_bank,
    input logic [ AXI_ID_W-1:0]                 reserve_id,
    input logic [   SLOT_W-1:0]                 new_slot,
    input logic [    SLOTS-1:0]                 used,
    input logic [    SLOTS-1:0]                 arrived,
    input logic [NUM_BANKS-1:0]                 fill_valid,
    input logic [NUM_BANKS-1:0][ROB_SLOT_W-1:0] fill_slot,
    input logic                                 pick,
    input logic [   SLOT_W-1:0]                 pick_slot,
    input logic [ AXI_ID_W-1:0]                 pick_id,
    input logic                                 p_valid,
    input logic [   SLOT_W-1:0]                 p_slot,
    input logic                                 d_valid,
    input logic                                 out_push_ready
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;

  logic [SLOT_W-1:0] order[NUM_IDS][$];
  logic [SLOT_W-1:0] expected_slot;
  logic expected_any;

  // Reservation
  reserve_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> free_any[reserve_bank])
  else $error("%m: reservation in full bank array %0d", reserve_bank);

  reserve_once :
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> !used[new_slot])
  else $error("%m: slot %0d reserved twice", new_slot);

  // Bank returns land in waiting slots only
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_fill
    fill_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_valid[b] |-> used[{BANK_W'(b), fill_slot[b]}] && !arrived[{BANK_W'(b), fill_slot[b]}])
    else $error("%m: bank %0d returned to slot %0d that waits for nothing", b, fill_slot[b]);

    // The array has no read-during-write result
    no_array_collision :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(p_valid && (p_slot[SLOT_W-1-:BANK_W] == BANK_W'(b)) && fill_valid[b]
          && (p_slot[ROB_SLOT_W-1:0] == fill_slot[b])))
    else $error("%m: array %0d read and written at slot %0d", b, fill_slot[b]);
  end

  out_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid |-> out_push_ready)
  else $error("%m: output queue refused a beat");

  // Release order per ID
  always_comb begin
    expected_any  = (order[pick_id].size() != 0);
    expected_slot = expected_any ? order[pick_id][0] : '0;
  end

  release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick |-> expected_any && (pick_slot == expected_slot))
  else $error("%m: ID %0d released slot %0d ahead of slot %0d", pick_id, pick_slot, expected_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < int'(NUM_IDS); i++) begin
        order[i].delete();
      end
    end else begin
      if (pick && expected_any) begin
        void'(order[pick_id].pop_front());
      end
      if (reserve) begin
        order[reserve_id].push_back(new_slot);
      end
    end
  end

endmodule

bind akm_ingress_rob akm_ingress_rob_chk u_akm_ingress_rob_chk (
    .clk(clk),
    .rst_n(rst_n),
    .free_any(free_any),
    .reserve(reserve),
    .reserve_bank(reserve_bank),
    .reserve_id(reserve_id),
    .new_slot(new_slot),
    .used(used),
    .arrived(arrived),
    .fill_valid(fill_valid),
    .fill_slot(fill_slot),
    .pick(pick),
    .pick_slot(pick_slot),
    .pick_id(pick_id),
    .p_valid(p_valid),
    .p_slot(p_slot),
    .d_valid(d_valid),
    .out_push_ready(out_push_ready)
);
