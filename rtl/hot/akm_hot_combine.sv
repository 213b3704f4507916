// Cross-lane combiner of merged hotness updates.
// The first stage compares every pair of lanes, and the second adds the
// counts of equal updates into the lowest lane that holds one and cancels the
// others, so the sub-tables see each (page, tenant, tier) once per cycle.
module akm_hot_combine
  import akm_pkg::*;
  import akm_hot_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            [NUM_BANKS-1:0] in_valid,
    input akm_hot_update_t [NUM_BANKS-1:0] in,

    output logic            [NUM_BANKS-1:0] out_valid,
    output akm_hot_update_t [NUM_BANKS-1:0] out
);

  logic [NUM_BANKS-1:0] compare_valid;
  akm_hot_update_t [NUM_BANKS-1:0] compare_update;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] equal;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] equal_q;

  logic [NUM_BANKS-1:0] first;
  logic [NUM_BANKS-1:0][HOT_SUM_W-1:0] sum;

  // Compare stage
  always_comb begin
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      for (int other = 0; other < NUM_BANKS; other++) begin
        equal[lane][other] = in_valid[lane] && in_valid[other]
            && (in[lane].page == in[other].page) && (in[lane].tenant == in[other].tenant)
            && (in[lane].in_hbm == in[other].in_hbm);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_valid <= '0;
    end else begin
      compare_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    compare_update <= in;
    equal_q <= equal;
  end

  // Add stage
  always_comb begin
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      first[lane] = compare_valid[lane];
      for (int other = 0; other < lane; other++) begin
        if (equal_q[lane][other]) begin
          first[lane] = 1'b0;
        end
      end
      sum[lane] = '0;
      for (int other = lane; other < NUM_BANKS; other++) begin
        if (equal_q[other][lane]) begin
          sum[lane] = sum[lane] + HOT_SUM_W'(compare_update[other].count);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else begin
      out_valid <= first;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      out[lane].page   <= compare_update[lane].page;
      out[lane].tenant <= compare_update[lane].tenant;
      out[lane].in_hbm <= compare_update[lane].in_hbm;
      out[lane].count  <= hot_saturate(sum[lane]);
    end
  end

endmodule
