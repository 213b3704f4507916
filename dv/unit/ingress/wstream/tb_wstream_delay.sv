// Holds back a share of one bank's write acknowledgements
module tb_wstream_delay
  import akm_pkg::*;
  import tb_ingress_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input logic clk,
    input logic rst_n,
    input int unsigned slow_percent,
    input int unsigned slow_min,
    input int unsigned slow_max,
    akm_dev_rsp_if.port bank_side,
    akm_dev_rsp_if.bank port_side
);

  typedef struct {
    longint unsigned due;
    akm_wr_rsp_t ack;
  } held_t;

  held_t held[NUM_DEV_PORTS][$];
  longint unsigned slow_acks;

  // Reads pass straight through
  assign port_side.rd_valid = bank_side.rd_valid;
  for (genvar p = 0; p < NUM_DEV_PORTS; p++) begin : g_read
    assign port_side.rd[p] = bank_side.rd[p];
  end

  // Index of the oldest due entry, or -1
  function automatic int oldest_due(int port);
    for (int k = 0; k < held[port].size(); k++) begin
      if (held[port][k].due <= cycle_now) begin
        return k;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int k;
    if (!rst_n) begin
      port_side.wr_valid <= '0;
      for (int p = 0; p < int'(NUM_DEV_PORTS); p++) begin
        held[p].delete();
      end
    end else begin
      for (int p = 0; p < int'(NUM_DEV_PORTS); p++) begin
        if (bank_side.wr_valid[p]) begin
          held_t entry;
          entry.ack = bank_side.wr[p];
          entry.due = cycle_now;
          if ($urandom_range(99) < slow_percent) begin
            entry.due = cycle_now + longint'($urandom_range(slow_max, slow_min));
            slow_acks++;
          end
          held[p].push_back(entry);
        end

        k = oldest_due(p);
        if (k >= 0) begin
          port_side.wr_valid[p] <= 1'b1;
          port_side.wr[p] <= held[p][k].ack;
          held[p].delete(k);
        end else begin
          port_side.wr_valid[p] <= 1'b0;
        end
      end
    end
  end

endmodule
