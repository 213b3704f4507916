// Common types, logging and helpers of the top-level testbench

typedef logic [DATA_W-1:0] line_data_t;
typedef logic [STRB_W-1:0] line_mask_t;
typedef logic [LINE_ADDR_W-1:0] line_t;
typedef longint unsigned cycle_t;

localparam cycle_t NEVER = 64'hFFFF_FFFF_FFFF_FFFF;
localparam longint unsigned RANGE_BYTES = 64'h40_0000_0000;
localparam int unsigned ERRORS_PRINTED = 200;
localparam int unsigned ERRORS_PER_KIND = 4;

// Limits of the whole-line check in the reference model
localparam int unsigned MODEL_RECS_MAX = 128;
localparam int unsigned MODEL_SEARCH_MAX = 2000000;

// Host stores form one ordered stream of writes
localparam longint HOST_STORE_STREAM = 64'h1_0000_0000;

class tb_log;
  static int unsigned errors;
  static int unsigned checks;
  static int unsigned printed;
  static int unsigned events[string];
  static int unsigned kinds[string];
  static cycle_t now;

  // Print a few errors of each kind: the first 40 characters with digits masked
  static function void error(string message);
    string kind = message.len() > 40 ? message.substr(0, 39) : message;
    errors++;
    for (int i = 0; i < kind.len(); i++) begin
      if (kind[i] >= "0" && kind[i] <= "9") kind[i] = "#";
    end
    if (kinds.exists(kind)) kinds[kind]++;
    else kinds[kind] = 1;
    if (printed < ERRORS_PRINTED && kinds[kind] <= ERRORS_PER_KIND) begin
      $display("ERROR cycle %0d: %s", now, message);
      printed++;
    end
  endfunction

  static function void report_errors();
    foreach (kinds[kind]) begin
      if (kinds[kind] > ERRORS_PER_KIND) begin
        $display("ERROR %0d errors in all like: %s", kinds[kind], kind);
      end
    end
  endfunction

  static function void check(bit ok, string message);
    checks++;
    if (!ok) error(message);
  endfunction

  static function void count(string name);
    if (events.exists(name)) events[name]++;
    else events[name] = 1;
  endfunction

  static function int unsigned seen(string name);
    return events.exists(name) ? events[name] : 0;
  endfunction

  static function void report();
    foreach (events[name]) $display("cover %s %0d", name, events[name]);
  endfunction
endclass

function automatic bit chance(int unsigned percent);
  return $urandom_range(99) < percent;
endfunction

function automatic int unsigned pick(int unsigned count);
  return count <= 1 ? 0 : $urandom_range(count - 1);
endfunction

// A string ternary pads the shorter word, so the name is chosen here
function automatic string bias_name(bit device);
  if (device) return "device";
  return "host";
endfunction

function automatic line_data_t random_line();
  line_data_t data;
  for (int i = 0; i < DATA_W / 32; i++) data[i*32+:32] = $urandom;
  return data;
endfunction

function automatic line_mask_t random_mask();
  return {$urandom, $urandom};
endfunction

function automatic string hex_byte_list(byte unsigned values[$]);
  string text = "";
  foreach (values[i]) text = {text, $sformatf(" %02x", values[i])};
  return text;
endfunction

// One beat of a device burst
typedef struct {
  logic [AXI_ADDR_W-1:0] addr;
  line_t line;
  line_mask_t lanes;
} tb_beat_t;

// Beat addresses and byte lanes as AXI4 defines them for a 64-byte bus
function automatic void burst_beats(input logic [AXI_ADDR_W-1:0] start, input int unsigned len,
                                    input int unsigned size, input logic [1:0] burst,
                                    ref tb_beat_t beats[$]);
  longint unsigned nbytes = 64'd1 << size;
  longint unsigned count = len + 1;
  longint unsigned first = start;
  longint unsigned aligned = first & ~(nbytes - 1);
  longint unsigned wrap_bytes = nbytes * count;
  longint unsigned wrap_low = (first / wrap_bytes) * wrap_bytes;
  beats.delete();
  for (longint unsigned i = 0; i < count; i++) begin
    longint unsigned addr;
    longint unsigned lower;
    longint unsigned upper;
    tb_beat_t beat;
    if (burst == AXI_BURST_FIXED || i == 0) addr = first;
    else if (burst == AXI_BURST_INCR) addr = aligned + i * nbytes;
    else addr = wrap_low + ((aligned - wrap_low + i * nbytes) % wrap_bytes);
    beat.addr = addr;
    beat.line = addr[FLAT_ADDR_W-1:LINE_OFFSET_W];
    lower = addr % LINE_BYTES;
    upper = (addr & ~(nbytes - 1)) % LINE_BYTES + nbytes - 1;
    beat.lanes = '0;
    for (longint unsigned b = lower; b <= upper; b++) beat.lanes[b] = 1'b1;
    beats.push_back(beat);
  end
endfunction
