// Stimulus, reference memory and shared knobs of the ingress testbench
package tb_ingress_pkg;
  import akm_pkg::*;

  typedef logic [DATA_W-1:0] line_data_t;
  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;

  typedef struct {
    logic [TENANT_W-1:0] tenant;
    line_t line;
  } fault_expect_t;

  // Knobs, set by the test
  int unsigned bursts_per_port = 200;
  int unsigned write_percent = 50;
  int unsigned id_count = 8;
  int unsigned decerr_percent = 0;
  int unsigned poison_percent = 0;
  int unsigned lock_percent = 0;
  int unsigned fixed_percent = 20;
  int unsigned wrap_percent = 20;
  int unsigned max_len = 15;
  int unsigned write_max_len = 255;
  int unsigned long_percent = 2;
  bit full_line_incr = 0;
  int unsigned single_percent = 0;
  int unsigned ax_valid_percent = 70;
  int unsigned w_valid_percent = 80;
  int unsigned rready_percent = 80;
  int unsigned bready_percent = 80;
  int unsigned bank_ready_percent = 80;
  int unsigned bank_latency_min = 1;
  int unsigned bank_latency_max = 30;
  int unsigned bank_slow_percent = 10;
  bit bank_in_order = 0;
  int unsigned hold_percent = 0;
  int unsigned side_percent = 10;
  int unsigned side_requests = 40;
  int unsigned max_outstanding = 12;
  int unsigned pool_pages = 6;
  bit unlimited_bursts = 0;

  // Shared state
  bit stimulus_on;
  longint unsigned cycle_now;
  int unsigned error_count;
  line_data_t expected_memory[line_t];
  bit unknown_lines[line_t];
  int unsigned read_locks[line_t];
  bit write_locks[line_t];
  axi_addr_t page_pool[$];
  akm_line_req_t host_expect[NUM_BANKS][$];
  akm_line_req_t probe_expect[NUM_BANKS][$];
  fault_expect_t fault_expect[NUM_DEV_PORTS][$];
  int unsigned bank_requests[NUM_DEV_PORTS];
  int unsigned expected_bank_requests[NUM_DEV_PORTS];
  bit master_idle[NUM_DEV_PORTS];
  bit side_idle[NUM_BANKS];
  bit bank_idle[NUM_BANKS];
  longint unsigned r_beats[NUM_DEV_PORTS];
  int unsigned held_takes_checked;

  function automatic void fail(string message);
    $display("ERROR: [cycle %0d] %s", cycle_now, message);
    error_count++;
    if (error_count >= 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // Environment functions shared by the bank models and the scoreboard
  function automatic line_data_t initial_data(line_t line);
    line_data_t data;
    for (int i = 0; i < DATA_W / 32; i++) begin
      data[32*i+:32] = (line * 32'h0100_0193) ^ (32'(i) * 32'h9E37_79B9) ^ 32'h5A5A_0000;
    end
    return data;
  endfunction

  function automatic bit is_poisoned(line_t line);
    logic [31:0] mixed;
    if (poison_percent == 0) begin
      return 1'b0;
    end
    mixed = (line ^ (line >> 7)) * 32'h2545_F491;
    return ((mixed >> 20) % 100) < poison_percent;
  endfunction

  function automatic logic [TENANT_W-1:0] tenant_of(axi_addr_t addr);
    return addr[15:12] ^ addr[19:16];
  endfunction

  function automatic logic [TENANT_W-1:0] tenant_of_line(line_t line);
    return line[9:6] ^ line[13:10];
  endfunction

  function automatic line_data_t expected_line(line_t line);
    return expected_memory.exists(line) ? expected_memory[line] : initial_data(line);
  endfunction

  function automatic line_data_t random_data();
    line_data_t data;
    for (int i = 0; i < DATA_W / 32; i++) begin
      data[32*i+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic logic [STRB_W-1:0] random_mask();
    return {$urandom, $urandom};
  endfunction

  // One AXI burst with its beats worked out from the AXI4 address rules
  class tb_burst;
    int unsigned port;
    bit write;
    logic [AXI_ID_W-1:0] id;
    axi_addr_t addr;
    int unsigned len;
    int unsigned size;
    logic [1:0] burst;
    bit lock;
    logic [AXI_USER_W-1:0] user;
    bit decerr;
    line_t beat_line[$];
    logic [STRB_W-1:0] beat_lanes[$];
    line_data_t wdata[$];
    logic [STRB_W-1:0] wstrb[$];
    int unsigned beats_done;
    bit lines[line_t];

    // Address_N and the byte lanes as the AXI4 specification writes them
    function void plan();
      longint unsigned start_address = longint'(addr);
      longint unsigned number_bytes = 1 << size;
      longint unsigned burst_length = len + 1;
      longint unsigned aligned_address = (start_address / number_bytes) * number_bytes;
      longint unsigned container = number_bytes * burst_length;
      longint unsigned wrap_boundary = (start_address / container) * container;
      longint unsigned address_n;
      longint unsigned lower;
      longint unsigned upper;
      logic [STRB_W-1:0] lanes;

      decerr = (addr >= (axi_addr_t'(1) << FLAT_ADDR_W));
      for (int unsigned n = 1; n <= burst_length; n++) begin
        if (n == 1 || burst == AXI_BURST_FIXED) begin
          address_n = start_address;
          lower = start_address - (start_address / LINE_BYTES) * LINE_BYTES;
          upper = aligned_address + (number_bytes - 1) - (start_address / LINE_BYTES) * LINE_BYTES;
        end else begin
          address_n = aligned_address + (n - 1) * number_bytes;
          if (burst == AXI_BURST_WRAP && address_n >= wrap_boundary + container) begin
            address_n = address_n - container;
          end
          lower = address_n - (address_n / LINE_BYTES) * LINE_BYTES;
          upper = lower + number_bytes - 1;
        end
        lanes = '0;
        for (longint unsigned byte_index = lower; byte_index <= upper; byte_index++) begin
          lanes[byte_index] = 1'b1;
        end
        beat_line.push_back(line_t'(address_n >> LINE_OFFSET_W));
        beat_lanes.push_back(lanes);
        if (!decerr) begin
          lines[line_t'(address_n>>LINE_OFFSET_W)] = 1'b1;
        end
      end

      if (write) begin
        for (int unsigned n = 0; n < burst_length; n++) begin
          wdata.push_back(random_data());
          case ($urandom_range(
              4
          ))
            0: wstrb.push_back('1);
            1: wstrb.push_back(random_mask());
            2: wstrb.push_back(beat_lanes[n]);
            3: wstrb.push_back(random_mask() & beat_lanes[n]);
            default: wstrb.push_back(($urandom_range(3) == 0) ? '0 : random_mask());
          endcase
        end
      end
    endfunction

    function int unsigned bank_beats();
      return decerr ? 0 : len + 1;
    endfunction

    function logic [1:0] write_response();
      if (decerr) begin
        return AXI_RESP_DECERR;
      end
      foreach (beat_line[n]) begin
        if (is_poisoned(beat_line[n])) begin
          return AXI_RESP_SLVERR;
        end
      end
      return AXI_RESP_OKAY;
    endfunction

    function string describe();
      return $sformatf(
          "port %0d %s id %0d addr %h len %0d size %0d burst %0d",
          port,
          write ? "write" : "read",
          id,
          addr,
          len,
          size,
          burst
      );
    endfunction
  endclass

  function automatic tb_burst new_burst(int unsigned port, bit write);
    tb_burst item = new();
    int unsigned roll;
    int unsigned number_bytes;
    int unsigned offset;
    int unsigned aligned;
    int unsigned max_beats;
    axi_addr_t page_base;
    int unsigned wrap_lengths[4] = '{1, 3, 7, 15};

    item.port = port;
    item.write = write;
    item.id = AXI_ID_W'($urandom_range(id_count - 1));
    item.lock = ($urandom_range(99) < lock_percent);
    if ($urandom_range(99) < decerr_percent) begin
      page_base = {2'($urandom_range(3, 1)), 26'($urandom), 12'h000};
    end else begin
      page_base = page_pool[$urandom_range(page_pool.size()-1)];
    end

    roll = $urandom_range(99);
    if (full_line_incr) begin
      item.burst = AXI_BURST_INCR;
      item.size  = LINE_OFFSET_W;
    end else begin
      item.burst = (roll < fixed_percent) ? AXI_BURST_FIXED
          : (roll < fixed_percent + wrap_percent) ? AXI_BURST_WRAP : AXI_BURST_INCR;
      item.size = $urandom_range(LINE_OFFSET_W);
    end
    number_bytes = 1 << item.size;

    case (item.burst)
      AXI_BURST_WRAP: begin
        item.len = wrap_lengths[$urandom_range(3)];
        offset   = $urandom_range(4095) & ~(number_bytes - 1);
      end
      AXI_BURST_FIXED: begin
        item.len = $urandom_range((max_len < 15) ? max_len : 15);
        offset   = $urandom_range(4095);
      end
      default: begin
        offset = $urandom_range(4095);
        if (full_line_incr) begin
          offset = offset & ~(LINE_BYTES - 1);
        end
        aligned   = offset & ~(number_bytes - 1);
        max_beats = (4096 - aligned) / number_bytes;
        if ($urandom_range(99) < single_percent) begin
          item.len = 0;
        end else if ($urandom_range(99) < long_percent) begin
          item.len = $urandom_range(255);
        end else begin
          item.len = $urandom_range(max_len);
        end
        if (item.len > max_beats - 1) begin
          item.len = max_beats - 1;
        end
      end
    endcase
    if (write && item.len > write_max_len) begin
      item.len = write_max_len;
    end

    item.addr = page_base | axi_addr_t'(offset);
    item.user = tenant_of(item.addr);
    item.plan();
    return item;
  endfunction

  // Line locks keep every check exact: a write owns its lines alone, reads share
  function automatic bit try_lock(tb_burst item);
    foreach (item.lines[line]) begin
      if (write_locks.exists(line)) begin
        return 1'b0;
      end
      if (item.write && read_locks.exists(line)) begin
        return 1'b0;
      end
    end
    foreach (item.lines[line]) begin
      if (item.write) begin
        write_locks[line] = 1'b1;
      end else if (read_locks.exists(line)) begin
        read_locks[line]++;
      end else begin
        read_locks[line] = 1;
      end
    end
    return 1'b1;
  endfunction

  function automatic void unlock(tb_burst item);
    foreach (item.lines[line]) begin
      if (item.write) begin
        write_locks.delete(line);
      end else if (read_locks.exists(line)) begin
        if (read_locks[line] <= 1) begin
          read_locks.delete(line);
        end else begin
          read_locks[line]--;
        end
      end
    end
  endfunction

  // Beats land in order, so a later beat to the same bytes wins
  function automatic void apply_write(tb_burst item);
    line_data_t data;
    logic [STRB_W-1:0] mask;
    if (item.decerr) begin
      return;
    end
    foreach (item.beat_line[n]) begin
      if (!is_poisoned(item.beat_line[n])) begin
        data = expected_line(item.beat_line[n]);
        mask = item.wstrb[n] & item.beat_lanes[n];
        for (int unsigned i = 0; i < STRB_W; i++) begin
          if (mask[i]) begin
            data[8*i+:8] = item.wdata[n][8*i+:8];
          end
        end
        expected_memory[item.beat_line[n]] = data;
      end
    end
  endfunction

endpackage
