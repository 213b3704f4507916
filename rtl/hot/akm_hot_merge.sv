// Merge buffer of one lane's hotness reports.
// We hold one (page, tenant, tier, count) and fold every report that repeats
// it into the count. The held update leaves when a different report arrives,
// when its count is full or after HOT_MERGE_IDLE cycles without a report, so
// a lane sends at most one update per cycle.
module akm_hot_merge
  import akm_pkg::*;
  import akm_hot_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                accept,
    input logic                report_valid,
    input logic [  PAGE_W-1:0] report_page,
    input logic [TENANT_W-1:0] report_tenant,
    input logic                report_in_hbm,

    output logic            out_valid,
    output akm_hot_update_t out
);

  localparam logic [HOT_IDLE_W-1:0] LAST_IDLE = HOT_IDLE_W'(HOT_MERGE_IDLE - 1);

  logic input_valid;
  akm_hot_update_t input_update;

  logic held_valid;
  akm_hot_update_t held;
  logic [HOT_IDLE_W-1:0] held_idle;

  logic same;
  logic fold;
  logic release_held;

  // Input register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_valid <= 1'b0;
    end else begin
      input_valid <= accept && report_valid;
    end
  end

  always_ff @(posedge clk) begin
    input_update.page   <= report_page;
    input_update.tenant <= report_tenant;
    input_update.in_hbm <= report_in_hbm;
    input_update.count  <= HOT_COUNT_W'(1);
  end

  // Fold or release
  assign same = (input_update.page == held.page) && (input_update.tenant == held.tenant)
      && (input_update.in_hbm == held.in_hbm);
  assign fold = input_valid && held_valid && same && (held.count != '1);
  assign release_held = held_valid && !fold && (input_valid || (held_idle == LAST_IDLE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_idle  <= '0;
    end else begin
      if (input_valid) begin
        held_valid <= 1'b1;
        held_idle  <= '0;
      end else if (release_held) begin
        held_valid <= 1'b0;
        held_idle  <= '0;
      end else if (held_valid) begin
        held_idle <= held_idle + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fold) begin
      held.count <= held.count + 1'b1;
    end else if (input_valid) begin
      held <= input_update;
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= release_held;
    end
  end

  always_ff @(posedge clk) begin
    if (release_held) begin
      out <= held;
    end
  end

endmodule
