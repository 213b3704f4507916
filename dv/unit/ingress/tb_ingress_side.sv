// Host agent and probe source stand-ins for one bank
module tb_ingress_side
  import akm_pkg::*;
  import tb_ingress_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input logic clk,
    input logic rst_n,
    akm_line_req_if.src host,
    akm_line_req_if.src probe
);

  int unsigned host_sent;
  int unsigned probe_sent;

  function automatic akm_line_req_t random_request(bit is_host);
    akm_line_req_t item;
    logic [LINE_ADDR_W-1:0] line;
    line = $urandom;
    line[1:0] = BANK_W'(BANK) ^ line[7:6] ^ line[13:12];
    item.src = is_host ? SRC_HOST : SRC_PROBE;
    item.line = line;
    item.tenant = TENANT_W'($urandom);
    item.tag = REQ_TAG_W'($urandom);
    item.be = random_mask();
    item.data = random_data();
    if (is_host) begin
      item.op = akm_op_e'($urandom_range(OP_H_CLEANEVICT, OP_H_RDSHARED));
    end else begin
      // Probes carry no data, and the crossbar does not queue any for them
      item.be = '0;
      item.data = '0;
      item.op = akm_op_e'($urandom_range(OP_PRB_INV_WAY, OP_PRB_FLUSH_LINE));
      // Way probes carry a set and way, not a line of this bank
      if (item.op inside {OP_PRB_FLUSH_WAY, OP_PRB_INV_WAY}) begin
        item.line = $urandom;
      end
    end
    return item;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      host.valid  <= 1'b0;
      probe.valid <= 1'b0;
      host_expect[BANK].delete();
      probe_expect[BANK].delete();
      side_idle[BANK] = 1'b1;
    end else begin
      if (host.valid && host.ready) begin
        host_expect[BANK].push_back(host.req);
        host_sent++;
      end
      if (probe.valid && probe.ready) begin
        probe_expect[BANK].push_back(probe.req);
        probe_sent++;
      end
      if (!host.valid || host.ready) begin
        if (stimulus_on && host_sent < side_requests && $urandom_range(99) < side_percent) begin
          host.valid <= 1'b1;
          host.req   <= random_request(1'b1);
        end else begin
          host.valid <= 1'b0;
        end
      end
      if (!probe.valid || probe.ready) begin
        if (stimulus_on && probe_sent < side_requests && $urandom_range(99) < side_percent) begin
          probe.valid <= 1'b1;
          probe.req   <= random_request(1'b0);
        end else begin
          probe.valid <= 1'b0;
        end
      end
      side_idle[BANK] = (!stimulus_on || (host_sent >= side_requests && probe_sent >= side_requests))
          && !host.valid && !probe.valid && (host_expect[BANK].size() == 0)
          && (probe_expect[BANK].size() == 0);
    end
  end

endmodule
