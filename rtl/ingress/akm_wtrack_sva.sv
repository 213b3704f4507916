// Checker bound to akm_ingress_wtrack: B order, response and delivery per AXI ID.
module akm_wtrack_sva
  import akm_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [ WR_SLOTS-1:0]                used,
    input logic                                free_slot_valid,
    input logic [WR_SLOT_W-1:0]                free_slot,
    input logic                                alloc,
    input logic [ AXI_ID_W-1:0]                alloc_id,
    input logic [  AXI_LEN_W:0]                alloc_beats,
    input logic                                alloc_decerr,
    input logic                                beat_drop,
    input logic [WR_SLOT_W-1:0]                beat_drop_slot,
    input logic [NUM_BANKS-1:0]                ack_valid,
    input logic [NUM_BANKS-1:0][WR_SLOT_W-1:0] ack_slot,
    input logic [NUM_BANKS-1:0]                ack_err,
    input logic                                b_valid,
    input logic                                b_ready,
    input logic [ AXI_ID_W-1:0]                b_id,
    input logic [          1:0]                b_resp
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned WAIT_LIMIT = WR_SLOTS + OUT_DEPTH + 1;

  typedef struct packed {
    logic [WR_SLOT_W-1:0] slot;
    logic done;
    logic [1:0] resp;
  } burst_t;

  // Bursts wait under their ID from AW to B. A slot may be handed out again
  // while the B of its last burst still waits in the output queue, so a
  // finished slot marks the one burst listed on it that is not yet done.
  // We match on the slot and not on a wrapping burst number, because a burst
  // with a slow bank acknowledgement can outlive any number of later bursts
  // of other IDs and a reused number would mark it done early. The head of
  // every ID is kept in flops so that no combinational block reads a queue.
  // A burst is seen as done one cycle after its last beat, which is still no
  // later than the earliest B the tracker can send.
  int unsigned owed[WR_SLOTS];
  logic [1:0] resp[WR_SLOTS];
  logic [AXI_ID_W-1:0] slot_id[WR_SLOTS];
  logic [WR_SLOTS-1:0] slot_finished;
  logic [WR_SLOTS-1:0] finish_unmatched;
  burst_t bursts[NUM_IDS][$];
  logic [NUM_IDS-1:0] listed;
  logic [NUM_IDS-1:0] head_done;
  logic [1:0] head_resp[NUM_IDS];
  int unsigned done_beats[WR_SLOTS];
  logic [WR_SLOTS-1:0] slot_err;
  logic b_fire;
  logic [NUM_IDS-1:0] due_before;
  int unsigned waited[NUM_IDS];
  int unsigned longest_wait;
  logic any_due_twice;

  logic [WR_SLOTS-1:0] below_free;

  assign b_fire = b_valid && b_ready;
  assign below_free = (WR_SLOTS'(1) << free_slot) - 1'b1;

  always_comb begin
    for (int w = 0; w < int'(WR_SLOTS); w++) begin
      done_beats[w] = 0;
      slot_err[w]   = 1'b0;
      for (int b = 0; b < int'(NUM_BANKS); b++) begin
        if (ack_valid[b] && (ack_slot[b] == WR_SLOT_W'(w))) begin
          done_beats[w]++;
          slot_err[w] = slot_err[w] || ack_err[b];
        end
      end
      if (beat_drop && (beat_drop_slot == WR_SLOT_W'(w))) begin
        done_beats[w]++;
      end
    end
  end

  always_comb begin
    longest_wait  = 0;
    any_due_twice = |(head_done & due_before);
    for (int i = 0; i < int'(NUM_IDS); i++) begin
      if (waited[i] > longest_wait) begin
        longest_wait = waited[i];
      end
    end
  end

  // The burst lists are marked in place, like a testbench model
  // verilator lint_off BLKSEQ
  always_ff @(posedge clk) begin
    logic [1:0] final_resp;
    logic matched;

    if (!rst_n) begin
      for (int i = 0; i < int'(NUM_IDS); i++) begin
        bursts[i].delete();
        waited[i] <= 0;
      end
      for (int w = 0; w < int'(WR_SLOTS); w++) begin
        owed[w] <= 0;
      end
      slot_finished <= '0;
      finish_unmatched <= '0;
      listed <= '0;
      head_done <= '0;
      due_before <= '0;
    end else begin
      // Bursts whose last beat came in last cycle
      for (int w = 0; w < int'(WR_SLOTS); w++) begin
        matched = 1'b0;
        if (slot_finished[w]) begin
          foreach (bursts[slot_id[w]][k]) begin
            if (!matched && !bursts[slot_id[w]][k].done
                && (bursts[slot_id[w]][k].slot == WR_SLOT_W'(w))) begin
              bursts[slot_id[w]][k].done = 1'b1;
              bursts[slot_id[w]][k].resp = resp[w];
              matched = 1'b1;
            end
          end
        end
        finish_unmatched[w] <= slot_finished[w] && !matched;
      end

      // Beats in, and a burst is done with its last beat
      for (int w = 0; w < int'(WR_SLOTS); w++) begin
        final_resp = resp[w];
        if (slot_err[w] && (owed[w] != 0) && (resp[w] == AXI_RESP_OKAY)) begin
          final_resp = AXI_RESP_SLVERR;
        end
        resp[w] <= final_resp;
        slot_finished[w] <= (owed[w] != 0) && (owed[w] <= done_beats[w]);
        if ((owed[w] != 0) && (owed[w] <= done_beats[w])) begin
          owed[w] <= 0;
        end else if (owed[w] != 0) begin
          owed[w] <= owed[w] - done_beats[w];
        end
      end

      // Waits of finished heads, counted in cycles with BREADY high
      for (int i = 0; i < int'(NUM_IDS); i++) begin
        if (!head_done[i] || (b_fire && (b_id == AXI_ID_W'(i)))) begin
          waited[i] <= 0;
        end else if (b_ready) begin
          waited[i] <= waited[i] + 1;
        end
        due_before[i] <= head_done[i] && !(b_fire && (b_id == AXI_ID_W'(i)));
      end

      // B out and AW in
      if (b_fire && (bursts[b_id].size() != 0)) begin
        void'(bursts[b_id].pop_front());
      end
      if (alloc) begin
        owed[free_slot] <= int'(alloc_beats);
        resp[free_slot] <= alloc_decerr ? AXI_RESP_DECERR : AXI_RESP_OKAY;
        slot_id[free_slot] <= alloc_id;
        bursts[alloc_id].push_back('{slot: free_slot, done: 1'b0, resp: AXI_RESP_OKAY});
      end

      for (int i = 0; i < int'(NUM_IDS); i++) begin
        listed[i] <= (bursts[i].size() != 0);
        head_done[i] <= (bursts[i].size() != 0) && bursts[i][0].done;
        head_resp[i] <= (bursts[i].size() != 0) ? bursts[i][0].resp : AXI_RESP_OKAY;
      end
    end
  end
  // verilator lint_on BLKSEQ

  alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> free_slot_valid && owed[free_slot] == 0)
  else $error("%m: slot %0d handed out with %0d beats still owed", free_slot, owed[free_slot]);

  alloc_lowest_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> !used[free_slot] && ((used & below_free) == below_free))
  else $error("%m: slot %0d handed out above a free slot", free_slot);

  finish_listed :
  assert property (@(posedge clk) disable iff (!rst_n) finish_unmatched == '0)
  else $error("%m: a slot finished a burst that is not listed under its ID");

  b_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> listed[b_id])
  else $error("%m: B for ID %0d with no burst outstanding", b_id);

  b_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> head_done[b_id])
  else $error("%m: B for ID %0d before the last beat of its oldest burst", b_id);

  b_resp_matches :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_resp == head_resp[b_id])
  else $error("%m: B for ID %0d carries %0d, expected %0d", b_id, b_resp, head_resp[b_id]);

  b_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) any_due_twice |-> b_valid)
  else $error("%m: B channel idle while a finished burst waits");

  b_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) longest_wait < WAIT_LIMIT)
  else $error("%m: a finished burst waited %0d cycles for its B", longest_wait);

endmodule

bind akm_ingress_wtrack akm_wtrack_sva u_akm_wtrack_sva (
    .clk(clk),
    .rst_n(rst_n),
    .used(used),
    .free_slot_valid(free_any),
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
