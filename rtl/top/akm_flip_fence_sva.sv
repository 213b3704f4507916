// Flip fence from the flip slot to every bank, also proved in formal/fence
module akm_flip_fence_sva
  import akm_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             flip_start,
    input logic                             flip_wake,
    input logic [   PAGE_W-1:0]             flip_page,
    input logic                             fence_valid,
    input logic [NUM_BANKS-1:0]             device_miss,
    input logic [NUM_BANKS-1:0][PAGE_W-1:0] s3_page,
    input logic [NUM_BANKS-1:0]             passed
);

  // A flip is open from the cycle after its start up to the cycle before its wake
  logic flip_open;
  logic open_now;
  logic open_before;
  logic [PAGE_W-1:0] open_page_before;
  logic [NUM_BANKS-1:0] flipped_miss;

  assign open_now = flip_open && !flip_wake;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_open <= 1'b0;
      open_before <= 1'b0;
      open_page_before <= '0;
    end else begin
      if (flip_start) begin
        flip_open <= 1'b1;
      end else if (flip_wake) begin
        flip_open <= 1'b0;
      end
      open_before <= open_now;
      open_page_before <= flip_page;
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign flipped_miss[bank] = device_miss[bank] && open_before &&
        (s3_page[bank] == open_page_before);
  end

  flip_fence_up :
  assert property (@(posedge clk) disable iff (!rst_n) fence_valid == open_now)
  else $error("%m: fence is %0d while a flip is %0s", fence_valid, open_now ? "open" : "closed");

  flip_wake_open :
  assert property (@(posedge clk) disable iff (!rst_n) flip_wake |-> flip_open)
  else $error("%m: wake without an open flip");

  flip_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n) flip_start |-> !flip_open)
  else $error("%m: flip started while another is open");

  // A device miss on the open flip's page that was in S2 while the flip was open waits
  flip_device_miss_waits :
  assert property (@(posedge clk) disable iff (!rst_n) (flipped_miss & passed) == '0)
  else $error("%m: device op to page %h passed a bank under its flip", open_page_before);

endmodule

bind akm_top akm_flip_fence_sva u_akm_flip_fence_sva (
    .clk(clk),
    .rst_n(rst_n),
    .flip_start(u_mig.flip_start),
    .flip_wake(u_mig.flip_wake),
    .flip_page(u_mig.flip_page),
    .fence_valid(u_mig.fence_valid),
    .device_miss({
      g_bank[3].u_bank.u_pipe.u_akm_bank_fence_sva.device_miss,
      g_bank[2].u_bank.u_pipe.u_akm_bank_fence_sva.device_miss,
      g_bank[1].u_bank.u_pipe.u_akm_bank_fence_sva.device_miss,
      g_bank[0].u_bank.u_pipe.u_akm_bank_fence_sva.device_miss
    }),
    .s3_page({
      g_bank[3].u_bank.u_pipe.u_akm_bank_fence_sva.s3_page,
      g_bank[2].u_bank.u_pipe.u_akm_bank_fence_sva.s3_page,
      g_bank[1].u_bank.u_pipe.u_akm_bank_fence_sva.s3_page,
      g_bank[0].u_bank.u_pipe.u_akm_bank_fence_sva.s3_page
    }),
    .passed({
      g_bank[3].u_bank.u_pipe.u_akm_bank_fence_sva.passed,
      g_bank[2].u_bank.u_pipe.u_akm_bank_fence_sva.passed,
      g_bank[1].u_bank.u_pipe.u_akm_bank_fence_sva.passed,
      g_bank[0].u_bank.u_pipe.u_akm_bank_fence_sva.passed
    })
);
