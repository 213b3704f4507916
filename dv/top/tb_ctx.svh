// State shared by the agents: models, error plans and the link start-up

typedef class tb_host_agent;

class tb_addr_set;
  line_t lines[$];

  function line_t pick_line();
    return lines[pick(lines.size())];
  endfunction

  // A few lines in two pages, so that requests collide
  function void make_small(int unsigned count);
    longint unsigned page0 = {$urandom, $urandom} % (64'd1 << PAGE_W);
    longint unsigned page1 = {$urandom, $urandom} % (64'd1 << PAGE_W);
    lines.delete();
    for (int unsigned i = 0; i < count; i++) begin
      longint unsigned page = i % 2 == 0 ? page0 : page1;
      lines.push_back(line_t'(page * LINES_PER_PAGE + pick(LINES_PER_PAGE)));
    end
  endfunction

  // Many lines over many pages anywhere in the range
  function void make_large(int unsigned count, int unsigned pages);
    longint unsigned page_list[$];
    for (int unsigned i = 0; i < pages; i++) begin
      page_list.push_back({$urandom, $urandom} % (64'd1 << PAGE_W));
    end
    lines.delete();
    for (int unsigned i = 0; i < count; i++) begin
      lines.push_back(line_t'(page_list[pick(pages)] * LINES_PER_PAGE + pick(LINES_PER_PAGE)));
    end
  endfunction

  function void add_page(longint unsigned page);
    for (int i = 0; i < LINES_PER_PAGE; i++) lines.push_back(line_t'(page * LINES_PER_PAGE + i));
  endfunction
endclass

class tb_ctx;
  tb_ref_model model;
  tb_sparse_mem ddr;
  tb_sparse_mem hbm;
  tb_tier_watch tiers;
  tb_bias_model bias;
  tb_host_agent host;
  cycle_t now;

  // Fills of these lines and pages may fail with SLVERR or GO_ERR
  bit fail_lines[line_t];
  bit fail_pages[longint unsigned];

  // First cycle the block can have seen hl_host_ready high, per host port
  cycle_t ready_edge[NUM_HOST_PORTS];

  function new();
    model = new();
    ddr   = new("ddr");
    hbm   = new("hbm");
    tiers = new(hbm);
    bias  = new();
    tiers.bias = bias;
    foreach (ready_edge[p]) ready_edge[p] = NEVER;
  endfunction

  function bit fill_may_fail(line_t line);
    return fail_lines.exists(line) || fail_pages.exists(page_of(line));
  endfunction

  function bit device_biased(line_t line);
    return bias.device_biased(page_of(line));
  endfunction

  // Traffic may flow at a sampling edge only after both ports were seen ready
  function bit traffic_allowed(cycle_t at);
    foreach (ready_edge[p]) if (ready_edge[p] == NEVER || ready_edge[p] > at) return 0;
    return 1;
  endfunction
endclass
