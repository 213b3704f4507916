// S4 and S5 of the bank pipeline: the data array in four single-port sub-banks
// (one per group of four ways), the write-back buffer data and the answers. A
// write that needs no read goes in S4, a read-modify-write writes in S5.
module akm_bank_data
  import akm_pkg::*;
  import akm_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          action_valid,
    input akm_data_action_t              action,
    input logic             [DATA_W-1:0] data,
    input logic             [DATA_W-1:0] fill_data,

    // Sub-bank that S5 writes next cycle, and host ops in S4 and S5
    output logic       busy,
    output logic [1:0] busy_group,
    output logic       s4_host,
    output logic       s5_host,

    output logic              wbb_write_valid,
    output logic [ WBB_W-1:0] wbb_write_idx,
    output logic [DATA_W-1:0] wbb_write_data,

    output logic            grant_push,
    output akm_host_grant_t grant,

    output logic        [NUM_DEV_PORTS-1:0] rd_valid,
    output akm_rd_rsp_t                     rd_rsp,
    output logic        [NUM_DEV_PORTS-1:0] wr_valid,
    output akm_wr_rsp_t                     wr_rsp
);

  akm_data_action_t s4_action;
  akm_data_action_t s5_action;
  logic [DATA_W-1:0] s4_data;
  logic [DATA_W-1:0] s5_data;
  logic [DATA_W-1:0] s4_fill_data;
  logic [DATA_W-1:0] s5_fill_data;
  logic [DATA_W-1:0] ram_rdata[DATA_SUBBANKS];
  logic [DATA_W-1:0] s4_early_data;
  logic [DATA_W-1:0] s5_ram_data;
  logic [DATA_W-1:0] s5_merged;
  logic [DATA_W-1:0] s5_answer;
  logic s4_access;
  logic s5_late_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_action <= '0;
      s5_action <= '0;
    end else begin
      s4_action <= action;
      s4_action.valid <= action_valid;
      s5_action <= s4_action;
    end
  end

  always_ff @(posedge clk) begin
    s4_data      <= data;
    s4_fill_data <= fill_data;
    s5_data      <= s4_data;
    s5_fill_data <= s4_fill_data;
  end

  // Data array
  assign s4_access = s4_action.valid && (s4_action.data_read || s4_action.data_write);
  assign s5_late_write = s5_action.valid && s5_action.data_read && s5_action.data_write;
  assign s4_early_data = merge_bytes(s4_fill_data, s4_data, s4_action.be);
  assign s5_ram_data = ram_rdata[s5_action.way[BANK_WAY_W-1-:2]];
  assign s5_merged = merge_bytes(
      s5_action.base_fill ? s5_fill_data : s5_ram_data, s5_data, s5_action.be
  );
  assign s5_answer = s5_action.rsp_from_fill ? s5_fill_data : s5_ram_data;

  for (genvar g = 0; g < DATA_SUBBANKS; g++) begin : g_data
    logic s4_here;
    logic s5_here;

    assign s4_here = s4_access && s4_action.way[BANK_WAY_W-1-:2] == 2'(g);
    assign s5_here = s5_late_write && s5_action.way[BANK_WAY_W-1-:2] == 2'(g);

    akm_ram_sp #(
        .WIDTH(DATA_W),
        .DEPTH(DATA_DEPTH)
    ) u_data (
        .clk(clk),
        .en(s4_here || s5_here),
        .we(s5_here || (s4_here && !s4_action.data_read)),
        .addr(s5_here ? {s5_action.set, s5_action.way[1:0]} : {s4_action.set, s4_action.way[1:0]}),
        .wdata(s5_here ? s5_merged : s4_early_data),
        .rdata(ram_rdata[g])
    );
  end

  assign busy = s4_action.valid && s4_action.data_read && s4_action.data_write;
  assign busy_group = s4_action.way[BANK_WAY_W-1-:2];
  assign s4_host = s4_action.valid && s4_action.host;
  assign s5_host = s5_action.valid && s5_action.host;

  assign wbb_write_valid = s5_action.valid && s5_action.wbb_write;
  assign wbb_write_idx = s5_action.wbb_idx;
  assign wbb_write_data = s5_action.wbb_from_ram ? s5_ram_data : s5_data;

  // Answers
  assign grant_push = s5_action.valid && s5_action.grant;
  assign grant.opcode = s5_action.grant_op;
  assign grant.line = s5_action.line;
  assign grant.data = (s5_action.grant_op == DRSP_GO_S || s5_action.grant_op == DRSP_GO_E) ?
      s5_answer : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid <= '0;
      wr_valid <= '0;
    end else begin
      rd_valid <= '0;
      wr_valid <= '0;
      if (s5_action.valid && s5_action.rd_rsp) begin
        rd_valid[s5_action.port] <= 1'b1;
      end
      if (s5_action.valid && s5_action.wr_rsp) begin
        wr_valid[s5_action.port] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    rd_rsp.tag  <= s5_action.tag;
    rd_rsp.err  <= s5_action.err;
    rd_rsp.data <= s5_action.err ? '0 : s5_answer;
    wr_rsp.tag  <= s5_action.tag;
    wr_rsp.err  <= s5_action.err;
  end

endmodule
