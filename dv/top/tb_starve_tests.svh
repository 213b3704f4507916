// Write-back buffer starvation seen from the ports

localparam int unsigned WBB_ENTRIES = 32;
localparam int unsigned STARVE_STREAMS = WBB_ENTRIES - 1;
localparam int unsigned STARVE_WRITE_LATENCY = 1000;
localparam int unsigned STARVE_READ_LATENCY = 100;

// A write-back at the ports takes its page's table walk and the DDR5 write, and we allow one
// more read latency for the lane and port queues
localparam int unsigned STARVE_WB_LATENCY = STARVE_WRITE_LATENCY + 2 * STARVE_READ_LATENCY;

// The bank's own bound for one claim against the streams, at that write-back latency
localparam int unsigned STARVE_CLAIM = 2 * STARVE_WB_LATENCY + 250;

// Slack for the host link, APB polling and the flip's start
localparam int unsigned STARVE_SLACK = 100;

localparam int unsigned STARVE_DIRTY_EVICT_BOUND = STARVE_CLAIM + STARVE_WB_LATENCY + STARVE_SLACK;
localparam int unsigned STARVE_FLUSH_BOUND = 2 * STARVE_CLAIM + STARVE_WB_LATENCY + STARVE_SLACK;
localparam int unsigned STARVE_FLIP_BOUND = 2 * STARVE_CLAIM + STARVE_WB_LATENCY
    + 4 * STARVE_READ_LATENCY + STARVE_SLACK;
localparam int unsigned STARVE_EVICTION_BOUND = STARVE_CLAIM + STARVE_READ_LATENCY + STARVE_SLACK;

// How long a claim is followed past its bound, so that the log shows how far it got
localparam int unsigned STARVE_GIVE_UP = 30000;

// Write-backs of the starved bank that must be at the memory before a claim is sent
localparam int unsigned STARVE_HELD_LEAST = 24;

localparam int unsigned STREAM_TENANT_EVEN = 5;
localparam int unsigned STREAM_TENANT_ODD = 7;
localparam int unsigned FLUSH_TENANT = 4;
localparam int unsigned EVICT_TENANT = 6;
localparam int unsigned STARVE_TAG_BIT = 14;
localparam int unsigned STARVE_POLL = 10;

typedef enum {
  CLAIM_DIRTY_EVICT,
  CLAIM_FLUSH,
  CLAIM_FLIP,
  CLAIM_EVICTION
} starve_claim_e;

class tb_starve_tests extends tb_close_tests;
  logic [BANK_W-1:0] starved_bank;
  line_t stream_lines[STARVE_STREAMS][2];
  bit streams_on;
  bit streams_quit;
  int unsigned streams_running;
  int unsigned stream_rounds;
  int unsigned held_peak;
  tb_host_req claim_req;
  tb_axi_txn claim_txn;
  logic [APB_DATA_W-1:0] claim_status;

  function new(tb_env env);
    super.new(env);
  endfunction

  task run_other(string name);
    case (name)
      "wbb_starve_top": wbb_starve_top();
      default: super.run_other(name);
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Helpers

  // Bank and set as the address map gives them
  function logic [BANK_W-1:0] map_bank(line_t line);
    return line[1:0] ^ line[7:6] ^ line[13:12];
  endfunction

  // A line of the starved bank whose low set bits (line[7:2]) are `slot`, so that it lands in
  // the same set in the full and the reduced build
  function line_t bank_slot_line(line_t base, int unsigned slot);
    line_t line = base;
    line[7:2] = slot[5:0];
    line[1:0] = starved_bank ^ line[7:6] ^ line[13:12];
    return line;
  endfunction

  function line_t fresh_base();
    line_t line = fresh_line();
    line[STARVE_TAG_BIT:0] = '0;
    return line;
  endfunction

  function bit starved_write(tb_mem_access access);
    return access != null && map_bank(line_t'(access.line)) == starved_bank;
  endfunction

  // Write-backs of the starved bank now at the DDR5 ports
  function int unsigned held_writes();
    int unsigned count = 0;
    foreach (env.ddr[p]) begin
      foreach (env.ddr[p].write_wait[i]) count += starved_write(env.ddr[p].write_wait[i]);
      foreach (env.ddr[p].write_list[i]) count += starved_write(env.ddr[p].write_list[i]);
      count += starved_write(env.ddr[p].write_head);
    end
    return count;
  endfunction

  // One stream reads a line and then writes part of it, alternating between two lines of one
  // set, so that every read misses and evicts the other line dirty
  task stream(int unsigned index);
    int unsigned port = index % NUM_DEV_PORTS;
    logic [AXI_ID_W-1:0] id = AXI_ID_W'(8 + index / NUM_DEV_PORTS);
    logic [AXI_USER_W-1:0] tenant = AXI_USER_W'(index % 2 == 0 ? STREAM_TENANT_EVEN :
                                                 STREAM_TENANT_ODD);
    int unsigned side = 0;
    streams_running++;
    while (!streams_quit) begin
      tb_axi_txn txn;
      line_t line = stream_lines[index][side];
      if (!streams_on) begin
        env.cycles(1);
        continue;
      end
      txn = env.dev[port].read_line(line, id, tenant);
      env.wait_txn(txn, 2 * STARVE_GIVE_UP);
      txn = env.dev[port].write_line(line, random_line(), random_mask(), id, tenant);
      env.wait_txn(txn, 2 * STARVE_GIVE_UP);
      side ^= 1;
      stream_rounds++;
    end
    streams_running--;
  endtask

  // Starts the streams and waits until the bank's buffer is held by their write-backs
  task streams_start(string text);
    int unsigned waited = 0;
    int unsigned held = 0;
    streams_on = 1;
    while (waited < 5000) begin
      env.cycles(1);
      waited++;
      held = held_writes();
      if (held > held_peak) held_peak = held;
      if (waited >= 2000 && held >= STARVE_HELD_LEAST) break;
    end
    tb_log::check(held >= STARVE_HELD_LEAST, $sformatf(
                  "%s: %0d write-backs of bank %0d at the memory after %0d cycles, want %0d",
                  text, held, starved_bank, waited, STARVE_HELD_LEAST));
    $display("starve: %s sent with %0d write-backs of bank %0d at the memory", text, held,
             starved_bank);
  endtask

  task streams_stop();
    streams_on = 0;
  endtask

  function void note_held();
    int unsigned held = held_writes();
    if (held > held_peak) held_peak = held;
  endfunction

  task claim_poll(starve_claim_e claim, output bit done);
    case (claim)
      CLAIM_DIRTY_EVICT: done = claim_req.complete;
      CLAIM_FLUSH: begin
        env.apb.read(REG_STATUS, claim_status);
        done = !claim_status[STATUS_FLUSH_BUSY];
      end
      CLAIM_FLIP: begin
        env.apb.read(REG_FLIP_STATUS, claim_status);
        done = !claim_status[FLIP_BUSY] && (claim_status[FLIP_DONE] || claim_status[FLIP_ERROR]);
      end
      default: done = claim_txn.done;
    endcase
  endtask

  // Judges one claim against its bound. A claim past its bound is followed to the give-up point
  // with the streams running, and then without them, which tells starvation from a hang.
  task claim_wait(starve_claim_e claim, string text, int unsigned bound, cycle_t sent);
    bit done;
    cycle_t took;
    claim_poll(claim, done);
    while (!done && env.now - sent < cycle_t'(STARVE_GIVE_UP)) begin
      env.cycles(STARVE_POLL);
      note_held();
      claim_poll(claim, done);
    end
    took = env.now - sent;
    if (done) begin
      $display("starve: %s finished %0d cycles after it was sent, bound %0d", text, took, bound);
    end else begin
      cycle_t stopped = env.now;
      streams_stop();
      while (!done && env.now - stopped < 20000) begin
        env.cycles(STARVE_POLL);
        claim_poll(claim, done);
      end
      if (done) begin
        $display("starve: %s still waiting %0d cycles after it was sent, done %0d cycles %s",
                 text, took, env.now - stopped, "after the streams stopped");
      end else begin
        tb_log::error($sformatf("%s did not finish %0d cycles after the streams stopped", text,
                                env.now - stopped));
      end
    end
    tb_log::check(took <= cycle_t'(bound), $sformatf(
                  "%s took %0d cycles or more, bound %0d", text, took, bound));
  endtask

  // -------------------------------------------------------------------------

  // Streams of read-then-write hold one bank's write-back buffer while a host DirtyEvict, a
  // range flush over dirty lines, a flip to device bias of a page with dirty host lines and
  // another tenant's dirty eviction each ask for an entry
  task wbb_starve_top();
    line_t base;
    line_t host_line;
    line_t flush_low;
    line_t flush_lines[$];
    line_t flip_lines[$];
    line_t evict_lines[2];
    line_t checked[$];
    longint unsigned flip_page;
    tb_axi_txn txns[$];
    logic [APB_DATA_W-1:0] status;
    logic [31:0] entry_want;

    env.start();
    directed_mode();
    env.set_memory_latency(STARVE_READ_LATENCY, STARVE_READ_LATENCY, 100, 1);
    foreach (env.ddr[p]) env.ddr[p].write_latency = STARVE_WRITE_LATENCY;
    env.set_tenant(STREAM_TENANT_EVEN, TREG_WAY_MASK, 32'h0001);
    env.set_tenant(STREAM_TENANT_ODD, TREG_WAY_MASK, 32'h0002);
    env.set_tenant(EVICT_TENANT, TREG_WAY_MASK, 32'h0004);

    // Stream lines in sets 0 to 30 of one bank, claim lines in sets 32 and up
    starved_bank = BANK_W'(pick(NUM_BANKS));
    base = fresh_base();
    for (int unsigned k = 0; k < STARVE_STREAMS; k++) begin
      stream_lines[k][0] = bank_slot_line(base, k);
      stream_lines[k][1] = stream_lines[k][0] ^ (line_t'(1) << STARVE_TAG_BIT);
      checked.push_back(stream_lines[k][0]);
      checked.push_back(stream_lines[k][1]);
    end
    host_line = bank_slot_line(fresh_base(), 40);
    flush_low = fresh_base() | line_t'(8'h80);
    for (int i = 0; i < 8; i++) flush_lines.push_back(flush_low + line_t'(i));
    evict_lines[0] = bank_slot_line(fresh_base(), 44);
    evict_lines[1] = evict_lines[0] ^ (line_t'(1) << STARVE_TAG_BIT);
    flip_page = 64'(page_of(fresh_base() | line_t'(8'hC0)));
    for (int i = 0; i < LINES_PER_PAGE && flip_lines.size() < 3; i++) begin
      if (map_bank(page_line(flip_page, i)) == starved_bank) begin
        flip_lines.push_back(page_line(flip_page, i));
      end
    end
    checked.push_back(host_line);
    foreach (flush_lines[i]) checked.push_back(flush_lines[i]);
    foreach (evict_lines[i]) checked.push_back(evict_lines[i]);
    foreach (checked[i]) env.preload(checked[i], random_line());
    make_page(flip_page, 0, 0);
    preload_page(flip_page);
    foreach (flip_lines[i]) checked.push_back(flip_lines[i]);
    $display("starve: bank %0d, %0d streams, write latency %0d, read latency %0d", starved_bank,
             STARVE_STREAMS, STARVE_WRITE_LATENCY, STARVE_READ_LATENCY);

    // Dirty lines for the claims, before the streams start
    host_take(host_line, HREQ_RDOWN);
    env.host.store(host_line, random_line(), '1, env.now);
    foreach (flush_lines[i]) begin
      txns.push_back(env.dev[i%NUM_DEV_PORTS].write_line(
                     flush_lines[i], random_line(), i % 2 == 0 ? '1 : random_mask(), 40,
                     AXI_USER_W'(FLUSH_TENANT)));
    end
    txns.push_back(env.dev[0].write_line(evict_lines[0], random_line(), '1, 41,
                                         AXI_USER_W'(EVICT_TENANT)));
    foreach (flip_lines[i]) begin
      host_take(flip_lines[i], HREQ_RDOWN);
      if (i < 2) env.host.store(flip_lines[i], random_line(), random_mask(), env.now);
    end
    foreach (txns[i]) env.wait_txn(txns[i]);
    txns.delete();

    for (int unsigned k = 0; k < STARVE_STREAMS; k++) begin
      automatic int unsigned index = k;
      fork
        stream(index);
      join_none
    end

    // Host DirtyEvict of a modified line
    streams_start("DirtyEvict");
    claim_req = env.host.request(HREQ_DIRTYEVICT, host_line, 0, '0, '0, 0);
    claim_wait(CLAIM_DIRTY_EVICT, "host DirtyEvict", STARVE_DIRTY_EVICT_BOUND, env.now);

    // Range flush over eight dirty lines, two of them in the starved bank
    streams_start("flush");
    env.apb.write(REG_FLUSH_LO, flush_low);
    env.apb.write(REG_FLUSH_HI, flush_low + 7);
    env.apb.write(REG_FLUSH_CMD, 32'h1);
    claim_wait(CLAIM_FLUSH, "range flush", STARVE_FLUSH_BOUND, env.now);
    env.apb.read(REG_INT_STATUS, status);
    tb_log::check(status[INT_FLUSH_DONE], "FLUSH_DONE not set after the flush");
    env.apb.write(REG_INT_STATUS, 32'h1 << INT_FLUSH_DONE);
    foreach (flush_lines[i]) begin
      line_data_t want;
      tb_log::check(env.ctx.model.settled_value(flush_lines[i], want)
                    && env.ctx.ddr.peek(64'(flush_lines[i])) == want, $sformatf(
                    "flushed line %h: memory %h, model %h", flush_lines[i],
                    env.ctx.ddr.peek(64'(flush_lines[i])), want));
    end

    // Flip to device bias of a page with two modified host lines in the starved bank
    streams_start("flip");
    entry_want = env.ctx.tiers.remap_entry(flip_page);
    entry_want[REMAP_BIAS] = 1'b1;
    start_flip(flip_page, 1, FLUSH_TENANT);
    claim_wait(CLAIM_FLIP, "flip to device bias", STARVE_FLIP_BOUND, env.now);
    env.ctx.bias.software_flip_ended(flip_page, 1);
    tb_log::check(claim_status == (32'h1 << FLIP_DONE), $sformatf(
                  "flip of page %h ended with FLIP_STATUS %h, want DONE alone", flip_page,
                  claim_status));
    tb_log::check(env.ctx.tiers.remap_entry(flip_page) == entry_want, $sformatf(
                  "page %h remap entry %h after the flip, want %h", flip_page,
                  env.ctx.tiers.remap_entry(flip_page), entry_want));
    foreach (flip_lines[i]) begin
      tb_log::check(env.host.state_of(flip_lines[i]) == HOST_I, $sformatf(
                    "host still holds line %h after the flip to device bias", flip_lines[i]));
    end

    // Another tenant's read miss that evicts its own dirty line
    streams_start("dirty eviction");
    claim_txn = env.dev[1].read_line(evict_lines[1], 42, AXI_USER_W'(EVICT_TENANT));
    claim_wait(CLAIM_EVICTION, "tenant 6 dirty eviction", STARVE_EVICTION_BOUND, env.now);

    // Everything drains, and every line reads back as the model has it
    streams_stop();
    streams_quit = 1;
    while (streams_running > 0) env.cycles(1);
    $display("starve: %0d stream rounds, at most %0d write-backs of bank %0d at the memory",
             stream_rounds, held_peak, starved_bank);
    env.drain();
    foreach (env.ddr[p]) env.ddr[p].write_latency = 0;
    env.sweep(checked, FLUSH_TENANT);
    expect_no_faults();
  endtask
endclass
