// Bank model: a flat memory that takes one request per cycle and answers
// every device port after a random latency, in random order
module tb_ingress_bank
  import akm_pkg::*;
  import tb_ingress_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input logic clk,
    input logic rst_n,
    akm_line_req_if.dst req,
    akm_dev_rsp_if.bank rsp,
    output logic [NUM_TENANTS-1:0] hold
);

  typedef struct {
    longint unsigned due;
    logic [REQ_TAG_W-1:0] tag;
    logic err;
    line_data_t data;
  } pending_t;

  line_data_t store[line_t];

  // Ready and hold of the cycle before the last edge. A request taken at an edge after a
  // cycle with ready high was loaded by the arbitration of that cycle.
  logic ready_before;
  logic [NUM_TENANTS-1:0] hold_before;
  pending_t read_pending[NUM_DEV_PORTS][$];
  pending_t write_pending[NUM_DEV_PORTS][$];

  function automatic longint unsigned due_cycle();
    if (bank_in_order) begin
      return cycle_now + bank_latency_min;
    end
    if ($urandom_range(99) < bank_slow_percent) begin
      return cycle_now + $urandom_range(200, bank_latency_max);
    end
    return cycle_now + $urandom_range(bank_latency_max, bank_latency_min);
  endfunction

  function automatic void take(akm_line_req_t item);
    pending_t   entry;
    line_data_t data;
    if (item.src == SRC_HOST) begin
      if (host_expect[BANK].size() == 0) begin
        fail($sformatf("bank %0d: host request %h not sent", BANK, item.line));
      end else if (item != host_expect[BANK][0]) begin
        fail($sformatf("bank %0d: host request %h out of order", BANK, item.line));
        void'(host_expect[BANK].pop_front());
      end else begin
        void'(host_expect[BANK].pop_front());
      end
      return;
    end
    if (item.src == SRC_PROBE) begin
      if (probe_expect[BANK].size() == 0) begin
        fail($sformatf("bank %0d: probe %h not sent", BANK, item.line));
      end else if (item != probe_expect[BANK][0]) begin
        fail($sformatf("bank %0d: probe %h out of order", BANK, item.line));
        void'(probe_expect[BANK].pop_front());
      end else begin
        void'(probe_expect[BANK].pop_front());
      end
      return;
    end
    if (item.src >= NUM_DEV_PORTS) begin
      fail($sformatf("bank %0d: request from source %0d", BANK, item.src));
      return;
    end
    if (bank_of(item.line) != BANK_W'(BANK)) begin
      fail($sformatf("bank %0d: line %h belongs to bank %0d", BANK, item.line, bank_of(item.line)));
    end
    if (item.tenant != tenant_of_line(item.line)) begin
      fail($sformatf(
           "bank %0d: line %h tenant %0d, expected %0d",
           BANK,
           item.line,
           item.tenant,
           tenant_of_line(
               item.line
           )
           ));
    end
    bank_requests[item.src]++;
    entry.due = due_cycle();
    entry.tag = item.tag;
    entry.err = is_poisoned(item.line);
    data = store.exists(item.line) ? store[item.line] : initial_data(item.line);
    case (item.op)
      OP_DEV_RD: begin
        entry.data = entry.err ? random_data() : data;
        read_pending[item.src].push_back(entry);
      end
      OP_DEV_WR: begin
        if (!entry.err) begin
          for (int unsigned i = 0; i < STRB_W; i++) begin
            if (item.be[i]) begin
              data[8*i+:8] = item.data[8*i+:8];
            end
          end
          store[item.line] = data;
        end
        write_pending[item.src].push_back(entry);
      end
      default: fail($sformatf("bank %0d: device op %0d", BANK, item.op));
    endcase
  endfunction

  // Index of a due entry, random among the due ones, or -1
  function automatic int pick_due(int port, bit write);
    int candidates[$];
    int size;
    longint unsigned due;
    size = write ? write_pending[port].size() : read_pending[port].size();
    for (int k = 0; k < size; k++) begin
      due = write ? write_pending[port][k].due : read_pending[port][k].due;
      if (due <= cycle_now) begin
        candidates.push_back(k);
        if (bank_in_order) begin
          break;
        end
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  always @(posedge clk) begin
    int k;
    if (!rst_n) begin
      req.ready <= 1'b0;
      hold <= '0;
      ready_before = 1'b0;
      hold_before = '0;
      rsp.rd_valid <= '0;
      rsp.wr_valid <= '0;
      for (int p = 0; p < int'(NUM_DEV_PORTS); p++) begin
        read_pending[p].delete();
        write_pending[p].delete();
      end
      bank_idle[BANK] = 1'b1;
    end else begin
      if (req.valid && req.ready) begin
        if (req.req.src < NUM_DEV_PORTS && ready_before && hold_before != '0) begin
          held_takes_checked++;
          if (hold_before[req.req.tenant]) begin
            fail($sformatf("bank %0d: port %0d request %h of held tenant %0d taken", BANK,
                           req.req.src, req.req.line, req.req.tenant));
          end
        end
        take(req.req);
      end
      ready_before = req.ready;
      hold_before = hold;
      req.ready <= ($urandom_range(99) < bank_ready_percent);
      if (hold_percent == 0) begin
        hold <= '0;
      end else if ($urandom_range(99) < hold_percent) begin
        k = $urandom_range(NUM_TENANTS - 1);
        hold[k] <= !hold[k];
      end

      for (int p = 0; p < int'(NUM_DEV_PORTS); p++) begin
        k = pick_due(p, 1'b0);
        if (k >= 0) begin
          rsp.rd_valid[p] <= 1'b1;
          rsp.rd[p] <= '{
              tag: read_pending[p][k].tag,
              err: read_pending[p][k].err,
              data: read_pending[p][k].data
          };
          read_pending[p].delete(k);
        end else begin
          rsp.rd_valid[p] <= 1'b0;
        end
        k = pick_due(p, 1'b1);
        if (k >= 0) begin
          rsp.wr_valid[p] <= 1'b1;
          rsp.wr[p] <= '{tag: write_pending[p][k].tag, err: write_pending[p][k].err};
          write_pending[p].delete(k);
        end else begin
          rsp.wr_valid[p] <= 1'b0;
        end
      end

      bank_idle[BANK] = 1'b1;
      for (int p = 0; p < int'(NUM_DEV_PORTS); p++) begin
        if (read_pending[p].size() != 0 || write_pending[p].size() != 0) begin
          bank_idle[BANK] = 1'b0;
        end
      end
    end
  end

endmodule
