// Sparse memory shared by the memory models of the lane and remap testbenches
package tb_mem_pkg;
  import akm_pkg::*;

  // Key of one memory line: tier (1 for DDR5) and line address
  typedef bit [LINE_ADDR_W:0] key_t;

  typedef struct {
    int source;
    logic [MEM_PORT_W-1:0] port;
    logic write;
    logic [MEM_ADDR_W-1:0] addr;
    logic [MEM_TAG_W-1:0] tag;
    logic [STRB_W-1:0] strb;
    longint cycle;
  } request_t;

  bit [DATA_W-1:0] store[key_t];
  bit error_key[key_t];
  bit write_error_key[key_t];
  request_t request_log[$];
  int unsigned read_count[key_t];

  int unsigned min_latency = 20;
  int unsigned max_latency = 60;
  int unsigned stall_percent = 10;
  bit idle_noise = 1'b0;

  // Hashes, typed in from the address map
  function automatic int hbm_port(input bit [33:0] hbm_addr);
    bit [27:0] hbm_line;
    hbm_line = hbm_addr[33:6];
    return int'(hbm_line[1:0] ^ hbm_line[7:6]);
  endfunction

  function automatic int ddr_port(input bit [37:0] addr);
    bit [31:0] line;
    line = addr[37:6];
    return 4 + int'(line[0] ^ line[6] ^ line[12]);
  endfunction

  function automatic key_t hbm_key(input bit [33:0] hbm_addr);
    return {1'b0, 32'(hbm_addr >> 6)};
  endfunction

  function automatic key_t ddr_key(input bit [37:0] addr);
    return {1'b1, addr[37:6]};
  endfunction

  function automatic bit [DATA_W-1:0] peek(input key_t key);
    return store.exists(key) ? store[key] : '0;
  endfunction

  // Remap table entries in HBM
  function automatic bit [33:0] entry_addr(input bit [21:0] remap_base, input bit [25:0] page);
    return (34'(remap_base) << 12) + (34'(page) << 2);
  endfunction

  function automatic bit [31:0] peek_entry(input bit [21:0] remap_base, input bit [25:0] page);
    bit [33:0] addr;
    bit [DATA_W-1:0] line;
    addr = entry_addr(remap_base, page);
    line = peek(hbm_key(addr));
    return line[32*addr[5:2]+:32];
  endfunction

  function automatic void poke_entry(input bit [21:0] remap_base, input bit [25:0] page,
                                     input bit [31:0] entry);
    bit [33:0] addr;
    bit [DATA_W-1:0] line;
    addr = entry_addr(remap_base, page);
    line = peek(hbm_key(addr));
    line[32*addr[5:2]+:32] = entry;
    store[hbm_key(addr)] = line;
  endfunction

  function automatic void reset_all();
    store.delete();
    error_key.delete();
    write_error_key.delete();
    request_log.delete();
    read_count.delete();
  endfunction

endpackage
