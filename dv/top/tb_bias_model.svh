// Page bias as the testbench programs it into the remap table and as flips change it

class tb_bias_model;
  // Pages whose remap entry in the HBM model holds device bias
  bit device[longint unsigned];

  // Flips that may change a page's bias, by the cycle they were asked for
  cycle_t to_device_asked[longint unsigned];
  cycle_t to_host_asked[longint unsigned];
  bit host_asked[longint unsigned];

  // Last cycle the table write of a flip changed the page's bias
  cycle_t changed_at[longint unsigned];

  // Host requests in flight with their tenant, and the ones sent while their page was
  // device-biased
  int unsigned host_open[longint unsigned];
  int unsigned open_tenant[line_t];
  cycle_t sent_device[line_t];

  // HOST_BIAS faults that may come, as {line, tenant}, and pages for which one must come. A
  // request that meets a running flip waits for it without logging, so one fault per flip is
  // all that is certain, and none when a software flip to host bias may have raced it.
  bit fault_allowed[longint unsigned];
  bit fault_needed[longint unsigned];

  int unsigned flips_to_device;
  int unsigned flips_to_host;
  bit trace;

  // Requests in flight are lost with a reset
  function void host_reset();
    host_open.delete();
    open_tenant.delete();
    sent_device.delete();
  endfunction

  function longint unsigned fault_key(line_t line, int unsigned tenant);
    return (longint'(line) << TENANT_W) | longint'(tenant);
  endfunction

  function bit device_biased(longint unsigned page);
    return device.exists(page);
  endfunction

  // The test wrote the page's remap entry before traffic
  function void set_bias(longint unsigned page, bit to_device);
    if (to_device) device[page] = 1;
    else device.delete(page);
  endfunction

  function void software_flip(longint unsigned page, bit to_device, cycle_t now);
    if (to_device && !to_device_asked.exists(page)) to_device_asked[page] = now;
    if (!to_device && !to_host_asked.exists(page)) to_host_asked[page] = now;
    if (!to_device) fault_needed.delete(page);
  endfunction

  // A software flip that ended without a change (error, or the bias was already there)
  function void software_flip_ended(longint unsigned page, bit to_device);
    if (to_device) to_device_asked.delete(page);
    else if (!host_asked.exists(page)) to_host_asked.delete(page);
  endfunction

  // A flip that host requests asked for ended with FLIP_ERR, so the page keeps its bias and a
  // later table write needs a new request
  function void flip_failed(longint unsigned page, bit to_device);
    if (to_device) begin
      to_device_asked.delete(page);
    end else begin
      to_host_asked.delete(page);
      host_asked.delete(page);
    end
  endfunction

  function int unsigned host_open_on(longint unsigned page);
    return host_open.exists(page) ? host_open[page] : 0;
  endfunction

  function bit flip_pending(longint unsigned page);
    return to_device_asked.exists(page) || to_host_asked.exists(page);
  endfunction

  // A snoop is wrong for a device-biased page, except for the drain of a flip to device bias
  function bit snoop_allowed(line_t line);
    longint unsigned page = page_of(line);
    return !device.exists(page) || to_device_asked.exists(page);
  endfunction

  function bit asks_flip(akm_hreq_e op);
    return op == HREQ_RDSHARED || op == HREQ_RDOWN || op == HREQ_WRLINE;
  endfunction

  function void host_sent(akm_hreq_e op, line_t line, int unsigned tenant, cycle_t now);
    longint unsigned page = page_of(line);
    if (!asks_flip(op)) return;
    host_open[page]   = host_open_on(page) + 1;
    open_tenant[line] = tenant;
    if (device.exists(page) || to_device_asked.exists(page)) begin
      fault_allowed[fault_key(line, tenant)] = 1;
    end
    if (device.exists(page)) begin
      sent_device[line] = now;
      if (!to_host_asked.exists(page)) begin
        to_host_asked[page] = now;
        fault_needed[page]  = 1;
      end
      host_asked[page] = 1;
      tb_log::count("flip_host_request_device_page");
    end
  endfunction

  // A grant or Cmp may only leave once the page's remap entry says host bias
  function void host_answered(akm_hreq_e op, line_t line, bit granted, cycle_t now, string text);
    longint unsigned page = page_of(line);
    if (!asks_flip(op)) return;
    if (host_open_on(page) > 0) host_open[page]--;
    open_tenant.delete(line);
    if (sent_device.exists(line)) begin
      if (granted) begin
        tb_log::check(changed_at.exists(page) && changed_at[page] >= sent_device[line], $sformatf(
                      "%s: sent at %0d to a device-biased page, answered before its flip changed the table",
                      text,
                      sent_device[line]
                      ));
        tb_log::count("flip_host_answered_after_flip");
      end
      sent_device.delete(line);
    end
    if (granted) begin
      tb_log::check(!device.exists(page), $sformatf(
                    "%s: answered while the page's remap entry holds device bias", text));
    end
  endfunction

  // A table write changed the bias: a flip must have been asked for, and nothing else may change
  function void table_flipped(longint unsigned page, logic [31:0] old_entry, logic [31:0] new_entry,
                              cycle_t now, string text);
    bit to_device = new_entry[23];
    logic [31:0] others = 32'hFF7F_FFFF;
    tb_log::check((old_entry & others) == (new_entry & others), {
                  text, ": a flip changed more than the bias"});
    tb_log::check(device.exists(page) != to_device, $sformatf(
                  "%s: the model had the page %s-biased already", text, bias_name(to_device)));
    if (to_device) begin
      tb_log::check(to_device_asked.exists(page), {text, ": bias set to device with no flip asked"
                    });
      to_device_asked.delete(page);
      device[page] = 1;
      flips_to_device++;
      tb_log::count("flip_to_device_commit");

      // Host requests waiting on the page now find it device-biased and ask for a flip back
      foreach (open_tenant[line]) begin
        if (page_of(line) == page) begin
          fault_allowed[fault_key(line, open_tenant[line])] = 1;
          to_host_asked[page] = now;
          host_asked[page] = 1;
          fault_needed[page] = 1;
        end
      end
    end else begin
      tb_log::check(to_host_asked.exists(page), {text, ": bias set to host with no flip asked"});
      to_host_asked.delete(page);
      host_asked.delete(page);
      device.delete(page);
      flips_to_host++;
      tb_log::count("flip_to_host_commit");
    end
    changed_at[page] = now;
    if (trace) $display("bias %0d: %s", now, text);
  endfunction

  // A HOST_BIAS fault names a host request that could have found its page device-biased
  function bit host_bias_fault_ok(line_t line, int unsigned tenant, int unsigned source);
    return fault_allowed.exists(fault_key(line, tenant)) && source == FSRC_BANK0 + bank_of(line);
  endfunction
endclass
