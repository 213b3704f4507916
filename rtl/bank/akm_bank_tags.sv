// Tag and snoop-filter arrays of one bank with their post-reset clear. Both
// are read in S1 and written in S3, and the last write is kept in flops for
// the op whose read met that write.
module akm_bank_tags
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic init_done,

    input logic                  read_valid,
    input logic [BANK_SET_W-1:0] read_set,

    input  logic         [BANK_SET_W-1:0] lookup_set,
    output akm_tag_set_t                  tag_set,
    output akm_sf_set_t                   sf_set,

    input logic                          write_valid,
    input logic         [BANK_SET_W-1:0] write_set,
    input akm_tag_set_t                  tag_wdata,
    input akm_sf_set_t                   sf_wdata,

    output akm_tag_set_t last_tag,
    output akm_sf_set_t  last_sf
);

  logic [BANK_SET_W-1:0] sweep_set;
  logic sweep_busy;
  logic ram_we;
  logic [BANK_SET_W-1:0] ram_waddr;
  akm_tag_set_t tag_ram_wdata;
  akm_sf_set_t sf_ram_wdata;
  akm_tag_set_t tag_rdata;
  akm_sf_set_t sf_rdata;
  logic last_valid;
  logic [BANK_SET_W-1:0] last_set;

  // Clear sweep, one set per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_set  <= '0;
      sweep_busy <= 1'b1;
      init_done  <= 1'b0;
    end else if (sweep_busy) begin
      sweep_set <= sweep_set + 1'b1;
      if (sweep_set == BANK_SET_W'(BANK_SETS - 1)) begin
        sweep_busy <= 1'b0;
        init_done  <= 1'b1;
      end
    end
  end

  assign ram_we = sweep_busy || write_valid;
  assign ram_waddr = sweep_busy ? sweep_set : write_set;
  assign tag_ram_wdata = sweep_busy ? '0 : tag_wdata;
  assign sf_ram_wdata = sweep_busy ? '0 : sf_wdata;

  akm_ram_1r1w #(
      .WIDTH($bits(akm_tag_set_t)),
      .DEPTH(BANK_SETS)
  ) u_tag_ram (
      .clk(clk),
      .we(ram_we),
      .waddr(ram_waddr),
      .wdata(tag_ram_wdata),
      .re(read_valid),
      .raddr(read_set),
      .rdata(tag_rdata)
  );

  akm_ram_1r1w #(
      .WIDTH($bits(akm_sf_set_t)),
      .DEPTH(SF_SETS)
  ) u_sf_ram (
      .clk(clk),
      .we(ram_we),
      .waddr(ram_waddr),
      .wdata(sf_ram_wdata),
      .re(read_valid),
      .raddr(read_set),
      .rdata(sf_rdata)
  );

  // Last write. A read in the cycle of a write returns the old word, so the
  // request one behind takes the word from here.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_set   <= '0;
    end else if (ram_we) begin
      last_valid <= !sweep_busy;
      last_set   <= ram_waddr;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_we) begin
      last_tag <= tag_ram_wdata;
      last_sf  <= sf_ram_wdata;
    end
  end

  assign tag_set = (last_valid && last_set == lookup_set) ? last_tag : tag_rdata;
  assign sf_set  = (last_valid && last_set == lookup_set) ? last_sf : sf_rdata;

endmodule
