-- Bias flips of one page of two lines: one host agent, one device requester, the home bank, the flip slot and the probe engine

const
  DEVICE_LINE: 0;

type
  -- Line 1 is only read shared by the host, so it meets line 0 in the flip, the drain and the flush.
  Line: 0..1;
  Val: scalarset(2);

  Bias: enum {BIAS_HOST, BIAS_DEV};
  HostState: enum {H_I, H_S, H_E, H_M};
  BankState: enum {B_I, B_S, B_E, B_M};
  SfState: enum {SF_NONE, SF_S, SF_E};

  HostReq: enum {RdShared, RdOwn, DirtyEvict, CleanEvict};
  HostRsp: enum {RspI, RspS};
  DevRsp: enum {GO_S, GO_E, Cmp};
  Snoop: enum {BISnpInv, BISnpData};

  -- home transaction on a line, at most one at a time
  Txn: enum {T_IDLE, T_DEV_FILL, T_DEV_SNOOP, T_HOST_FILL, T_GO_HOLD, T_SF_EVICT, T_PRB_SNOOP};

  -- host request at the home: waiting to decide, parked in its replay entry, or parked in its tracker
  HostSlot: enum {HS_NONE, HS_WAIT, HS_PARKED, HS_TRACKER};

  FlipState: enum {F_IDLE, F_READ, F_DRAIN, F_COMMIT, F_SHOOT, F_REDRAIN};
  ProbeKind: enum {PK_NONE, PK_FLUSH, PK_DRAIN};
  ProbeState: enum {PR_IDLE, PR_SENT, PR_DONE};

  HostLine: record
    state: HostState;
    data: Val;
    busy: boolean;
    req: HostReq;

    -- device-to-host response and snoop, one of each per line
    rsp_valid: boolean;
    rsp_kind: DevRsp;
    rsp_data: Val;
    snoop_valid: boolean;
    snoop_kind: Snoop;
  end;

  HomeLine: record
    bank_state: BankState;
    bank_dirty: boolean;
    bank_data: Val;
    bias_known: boolean;
    bias_dev: boolean;
    sf: SfState;
    wb_valid: boolean;
    wb_data: Val;
    mem: Val;
    txn: Txn;

    -- host request slot
    host: HostSlot;
    host_kind: HostReq;
    host_data: Val;

    -- host-to-device snoop answer and GoAck
    snp_rsp_valid: boolean;
    snp_rsp_kind: HostRsp;
    snp_rsp_dirty: boolean;
    snp_rsp_data: Val;
    goack: boolean;

    probe: ProbeState;
  end;

var
  host: array[Line] of HostLine;
  home: array[Line] of HomeLine;
  ghost: array[Line] of Val;

  -- device requester, one request at a time
  dev_valid: boolean;
  dev_line: Line;
  dev_write: boolean;
  dev_val: Val;
  dev_parked: boolean;

  -- page bias in the remap table
  table_bias: Bias;

  -- flip slot, fence and requests
  flip: FlipState;
  flip_to_dev: boolean;
  fence: boolean;
  bank_req: boolean;
  soft_req: boolean;
  soft_to_dev: boolean;
  soft_used: boolean;

  -- probe engine shared by flushes and drains
  probe_kind: ProbeKind;
  drain_waiting: boolean;

-- helpers

function bias_of(dev: boolean): Bias;
begin
  return (dev ? BIAS_DEV : BIAS_HOST);
end;

-- Between the table write and the shootdown a cached translation may still hold the old bias.
function lane_bias(stale: boolean): Bias;
begin
  if stale then
    return (table_bias = BIAS_DEV ? BIAS_HOST : BIAS_DEV);
  else
    return table_bias;
  end;
end;

function below_data(l: Line): Val;
begin
  if home[l].wb_valid then
    return home[l].wb_data;
  else
    return home[l].mem;
  end;
end;

procedure write_back(l: Line; v: Val);
begin
  home[l].wb_valid := true;
  home[l].wb_data := v;
end;

procedure bank_invalidate(l: Line);
begin
  home[l].bank_state := B_I;
  undefine home[l].bank_dirty;
  undefine home[l].bank_data;
  home[l].bias_known := false;
  undefine home[l].bias_dev;
end;

procedure bank_install(l: Line; st: BankState; dirty: boolean; v: Val; known: boolean; dev: boolean);
begin
  home[l].bank_state := st;
  home[l].bank_dirty := dirty;
  home[l].bank_data := v;
  home[l].bias_known := known;
  if known then
    home[l].bias_dev := dev;
  else
    undefine home[l].bias_dev;
  end;
end;

procedure send_snoop(l: Line; kind: Snoop; t: Txn);
begin
  assert !host[l].snoop_valid "second snoop to a line";
  host[l].snoop_valid := true;
  host[l].snoop_kind := kind;
  home[l].txn := t;
end;

procedure clear_snoop_rsp(l: Line);
begin
  home[l].snp_rsp_valid := false;
  undefine home[l].snp_rsp_kind;
  undefine home[l].snp_rsp_dirty;
  undefine home[l].snp_rsp_data;
end;

procedure send_rsp(l: Line; kind: DevRsp; v: Val);
begin
  assert !host[l].rsp_valid "second response to a line";
  host[l].rsp_valid := true;
  host[l].rsp_kind := kind;
  if kind != Cmp then
    host[l].rsp_data := v;
  end;
end;

procedure clear_host_slot(l: Line);
begin
  home[l].host := HS_NONE;
  undefine home[l].host_kind;
  undefine home[l].host_data;
end;

procedure finish_dev();
begin
  dev_valid := false;
  undefine dev_line;
  undefine dev_write;
  undefine dev_val;
  dev_parked := false;
end;

procedure finish_dev_read(v: Val);
begin
  if v != ghost[dev_line] then
    error "device read returned stale data";
  end;
  finish_dev();
end;

-- A device write stores the whole line.
procedure finish_dev_write();
var
  l: Line;
begin
  l := dev_line;
  bank_install(l, B_M, true, dev_val, home[l].bank_state != B_I & home[l].bias_known,
               home[l].bank_state != B_I & home[l].bias_known & home[l].bias_dev);
  ghost[l] := dev_val;
  finish_dev();
end;

-- fence drop and wake
procedure end_flip();
begin
  flip := F_IDLE;
  undefine flip_to_dev;
  fence := false;

  -- wake: every parked op of the bank goes again
  if dev_valid then
    dev_parked := false;
  end;
  for l: Line do
    if home[l].host = HS_PARKED | home[l].host = HS_TRACKER then
      home[l].host := HS_WAIT;
    end;
  end;
end;

function flip_wanted(): Bias;
begin
  return bias_of(flip_to_dev);
end;

-- The second drain after a failed table write goes back the other way.
function drain_to_dev(): boolean;
begin
  if flip = F_REDRAIN then
    return !flip_to_dev;
  else
    return flip_to_dev;
  end;
end;

-- start state

ruleset v: Val; b: Bias do
  startstate "reset"
  begin
    for l: Line do
      host[l].state := H_I;
      undefine host[l].data;
      host[l].busy := false;
      undefine host[l].req;
      host[l].rsp_valid := false;
      undefine host[l].rsp_kind;
      undefine host[l].rsp_data;
      host[l].snoop_valid := false;
      undefine host[l].snoop_kind;

      home[l].bank_state := B_I;
      undefine home[l].bank_dirty;
      undefine home[l].bank_data;
      home[l].bias_known := false;
      undefine home[l].bias_dev;
      home[l].sf := SF_NONE;
      home[l].wb_valid := false;
      undefine home[l].wb_data;
      home[l].mem := v;
      ghost[l] := v;
      home[l].txn := T_IDLE;
      home[l].host := HS_NONE;
      undefine home[l].host_kind;
      undefine home[l].host_data;
      home[l].snp_rsp_valid := false;
      undefine home[l].snp_rsp_kind;
      undefine home[l].snp_rsp_dirty;
      undefine home[l].snp_rsp_data;
      home[l].goack := false;
      home[l].probe := PR_IDLE;
    end;

    dev_valid := false;
    undefine dev_line;
    undefine dev_write;
    undefine dev_val;
    dev_parked := false;

    table_bias := b;

    flip := F_IDLE;
    undefine flip_to_dev;
    fence := false;
    bank_req := false;
    soft_req := false;
    undefine soft_to_dev;
    soft_used := false;

    probe_kind := PK_NONE;
    drain_waiting := false;
  end;
end;

-- host agent

ruleset l: Line do

  rule "host sends RdShared"
    host[l].state = H_I & !host[l].busy
  ==>
  begin
    host[l].busy := true;
    host[l].req := RdShared;
    assert home[l].host = HS_NONE "second host request to a line";
    home[l].host := HS_WAIT;
    home[l].host_kind := RdShared;
  end;

  rule "host sends RdOwn"
    l = DEVICE_LINE & (host[l].state = H_I | host[l].state = H_S) & !host[l].busy
  ==>
  begin
    host[l].busy := true;
    host[l].req := RdOwn;
    assert home[l].host = HS_NONE "second host request to a line";
    home[l].host := HS_WAIT;
    home[l].host_kind := RdOwn;
  end;

  -- Line 1 drops its copy silently only, to keep the run within five minutes.
  rule "host sends CleanEvict"
    l = DEVICE_LINE & (host[l].state = H_S | host[l].state = H_E) & !host[l].busy
  ==>
  begin
    host[l].state := H_I;
    undefine host[l].data;
    host[l].busy := true;
    host[l].req := CleanEvict;
    assert home[l].host = HS_NONE "second host request to a line";
    home[l].host := HS_WAIT;
    home[l].host_kind := CleanEvict;
  end;

  rule "host sends DirtyEvict"
    host[l].state = H_M & !host[l].busy
  ==>
  begin
    home[l].host_data := host[l].data;
    host[l].state := H_I;
    undefine host[l].data;
    host[l].busy := true;
    host[l].req := DirtyEvict;
    assert home[l].host = HS_NONE "second host request to a line";
    home[l].host := HS_WAIT;
    home[l].host_kind := DirtyEvict;
  end;

  rule "host drops a clean line"
    (host[l].state = H_S | host[l].state = H_E) & !host[l].busy
  ==>
  begin
    host[l].state := H_I;
    undefine host[l].data;
  end;

  -- Every store writes the value the line does not hold, so a lost write shows.
  ruleset v: Val do
    rule "host stores"
      l = DEVICE_LINE & host[l].state = H_E & v != ghost[l]
    ==>
    begin
      host[l].state := H_M;
      host[l].data := v;
      ghost[l] := v;
    end;
  end;

  -- The host answers a snoop at once, whatever its own request is doing.
  rule "host answers snoop"
    host[l].snoop_valid & !home[l].snp_rsp_valid
  ==>
  begin
    home[l].snp_rsp_valid := true;
    if host[l].busy & host[l].req = DirtyEvict then
      assert host[l].state = H_I "host holds a line it is evicting";
      home[l].snp_rsp_kind := RspI;
      home[l].snp_rsp_dirty := true;
      home[l].snp_rsp_data := home[l].host_data;
    elsif host[l].state = H_M then
      home[l].snp_rsp_dirty := true;
      home[l].snp_rsp_data := host[l].data;
      if host[l].snoop_kind = BISnpInv then
        home[l].snp_rsp_kind := RspI;
        host[l].state := H_I;
        undefine host[l].data;
      else
        home[l].snp_rsp_kind := RspS;
        host[l].state := H_S;
      end;
    else
      home[l].snp_rsp_dirty := false;
      if host[l].state = H_I | host[l].snoop_kind = BISnpInv then
        home[l].snp_rsp_kind := RspI;
        host[l].state := H_I;
        undefine host[l].data;
      else
        home[l].snp_rsp_kind := RspS;
        host[l].state := H_S;
      end;
    end;
    host[l].snoop_valid := false;
    undefine host[l].snoop_kind;
  end;

  rule "host takes response"
    host[l].rsp_valid
  ==>
  begin
    if !host[l].busy then
      error "response for a line with no host request";
    end;
    switch host[l].rsp_kind
    case GO_S, GO_E:
      if host[l].req != RdShared & host[l].req != RdOwn then
        error "GO for a request that takes no grant";
      end;
      if host[l].rsp_kind = GO_S & host[l].req = RdOwn then
        error "GO_S for RdOwn";
      end;
      if host[l].rsp_data != ghost[l] then
        error "host read returned stale data";
      end;
      host[l].data := host[l].rsp_data;
      host[l].state := (host[l].rsp_kind = GO_S ? H_S : H_E);
      assert !home[l].goack "second GoAck";
      home[l].goack := true;
    case Cmp:
      if host[l].req != DirtyEvict & host[l].req != CleanEvict then
        error "Cmp for a read";
      end;
    end;
    host[l].busy := false;
    undefine host[l].req;
    host[l].rsp_valid := false;
    undefine host[l].rsp_kind;
    undefine host[l].rsp_data;
  end;

end;

-- device requester

ruleset l: Line do
  rule "device sends read"
    l = DEVICE_LINE & !dev_valid
  ==>
  begin
    dev_valid := true;
    dev_line := l;
    dev_write := false;
    dev_parked := false;
  end;

  ruleset v: Val do
    rule "device sends write"
      l = DEVICE_LINE & !dev_valid & v != ghost[l]
    ==>
    begin
      dev_valid := true;
      dev_line := l;
      dev_write := true;
      dev_val := v;
      dev_parked := false;
    end;
  end;
end;

-- software

ruleset to_dev: boolean do
  rule "software asks for a flip"
    !soft_used
  ==>
  begin
    soft_used := true;
    soft_req := true;
    soft_to_dev := to_dev;
  end;
end;

-- A flush starts while a flip reads the table and a host request to line 0 is parked in its
-- replay entry, so the flip's drain waits behind the flush. A flush that meets no parked op acts
-- on the line as an eviction does, one that meets a parked device op is the same case, and a
-- flush against plain traffic is the pipeline model's. It probes line 0 only, which line 1 would
-- meet in the same way, and ends with that probe.
rule "software starts a flush of the page"
  probe_kind = PK_NONE & flip = F_READ & home[0].host = HS_PARKED
==>
begin
  probe_kind := PK_FLUSH;
  home[0].probe := PR_SENT;
end;

-- home: bank and buffers

ruleset l: Line do

  rule "bank evicts a line"
    home[l].txn = T_IDLE & home[l].bank_state != B_I
  ==>
  begin
    if home[l].bank_dirty then
      write_back(l, home[l].bank_data);
    end;
    bank_invalidate(l);
  end;

  rule "write-back buffer drains"
    home[l].wb_valid
  ==>
  begin
    home[l].mem := home[l].wb_data;
    home[l].wb_valid := false;
    undefine home[l].wb_data;
  end;

  rule "home takes GoAck"
    home[l].goack
  ==>
  begin
    if home[l].txn != T_GO_HOLD then
      error "GoAck with no grant held";
    end;
    home[l].goack := false;
    home[l].txn := T_IDLE;
  end;

end;

-- home: device requests

-- A device request meets the line's replay chain behind a host request parked in its replay entry.
rule "home serves device read"
  dev_valid & !dev_write & !dev_parked & home[dev_line].txn = T_IDLE
  & home[dev_line].host != HS_PARKED & !host[dev_line].snoop_valid
==>
var
  l: Line;
begin
  l := dev_line;
  if home[l].bank_state != B_I then
    finish_dev_read(home[l].bank_data);
  elsif fence then
    dev_parked := true;
  elsif home[l].sf = SF_E then
    send_snoop(l, BISnpData, T_DEV_SNOOP);
  else
    home[l].txn := T_DEV_FILL;
  end;
end;

rule "home serves device write"
  dev_valid & dev_write & !dev_parked & home[dev_line].txn = T_IDLE
  & home[dev_line].host != HS_PARKED & !host[dev_line].snoop_valid
==>
var
  l: Line;
begin
  l := dev_line;
  if home[l].bank_state = B_E | home[l].bank_state = B_M then
    finish_dev_write();
  elsif fence then
    dev_parked := true;
  elsif home[l].sf != SF_NONE then
    send_snoop(l, BISnpInv, T_DEV_SNOOP);
  else
    finish_dev_write();
  end;
end;

ruleset l: Line; stale: boolean do
  rule "device fill returns"
    home[l].txn = T_DEV_FILL & (!stale | flip = F_SHOOT)
  ==>
  var
    b: Bias;
  begin
    b := lane_bias(stale);
    bank_install(l, (home[l].sf = SF_NONE ? B_E : B_S), false, below_data(l), true, b = BIAS_DEV);
    home[l].txn := T_IDLE;
    finish_dev_read(home[l].bank_data);
  end;
end;

-- home: host requests

ruleset l: Line do

  -- Host requests to the page park under the fence, and evictions go on.
  rule "home decides host read"
    home[l].host = HS_WAIT & home[l].txn = T_IDLE
    & (home[l].host_kind = RdShared | home[l].host_kind = RdOwn)
    & !host[l].rsp_valid
  ==>
  begin
    if fence then
      home[l].host := HS_PARKED;
    elsif home[l].bank_state != B_I & home[l].bias_known & home[l].bias_dev then
      bank_req := true;
      home[l].host := HS_PARKED;
    elsif home[l].bank_state != B_I & !home[l].bias_known then
      -- bias unknown: the line leaves the bank and the request runs as a miss
      if home[l].bank_dirty then
        write_back(l, home[l].bank_data);
      end;
      bank_invalidate(l);
      home[l].txn := T_HOST_FILL;
    elsif home[l].bank_state != B_I then
      if home[l].host_kind = RdShared then
        home[l].bank_state := B_S;
        home[l].sf := SF_S;
        send_rsp(l, GO_S, home[l].bank_data);
      else
        if home[l].bank_dirty then
          write_back(l, home[l].bank_data);
        end;
        send_rsp(l, GO_E, home[l].bank_data);
        bank_invalidate(l);
        home[l].sf := SF_E;
      end;
      home[l].txn := T_GO_HOLD;
      clear_host_slot(l);
    else
      home[l].txn := T_HOST_FILL;
    end;
  end;

  -- The fill, or the lane's bias-only answer for a fill from the write-back buffer, brings the bias.
  ruleset stale: boolean do
  rule "host fill returns"
    home[l].txn = T_HOST_FILL & !host[l].rsp_valid & (!stale | flip = F_SHOOT)
  ==>
  var
    b: Bias;
  begin
    b := lane_bias(stale);
    if b = BIAS_DEV then
      bank_req := true;
      home[l].host := HS_TRACKER;
    else
      if home[l].host_kind = RdShared then
        home[l].sf := SF_S;
        send_rsp(l, GO_S, below_data(l));
      else
        home[l].sf := SF_E;
        send_rsp(l, GO_E, below_data(l));
      end;
      clear_host_slot(l);
    end;
    home[l].txn := (b = BIAS_DEV ? T_IDLE : T_GO_HOLD);
  end;
  end;

  -- A DirtyEvict whose line was taken by a snoop is completed and dropped.
  rule "home takes DirtyEvict"
    home[l].host = HS_WAIT & home[l].host_kind = DirtyEvict & home[l].txn = T_IDLE
    & !host[l].rsp_valid
  ==>
  begin
    if home[l].sf = SF_E then
      assert home[l].bank_state = B_I "bank valid under a host owner";
      write_back(l, home[l].host_data);
      home[l].sf := SF_NONE;
    end;
    send_rsp(l, Cmp, home[l].host_data);
    clear_host_slot(l);
  end;

  rule "home takes CleanEvict"
    home[l].host = HS_WAIT & home[l].host_kind = CleanEvict & home[l].txn = T_IDLE
    & !host[l].rsp_valid
  ==>
  begin
    home[l].sf := SF_NONE;
    send_rsp(l, Cmp, home[l].mem);
    clear_host_slot(l);
  end;

  -- A full snoop filter set back-invalidates a victim that has nothing in flight.
  rule "snoop filter evicts"
    home[l].sf != SF_NONE & home[l].txn = T_IDLE & !host[l].snoop_valid
  ==>
  begin
    send_snoop(l, BISnpInv, T_SF_EVICT);
  end;

  rule "snoop completes"
    home[l].snp_rsp_valid
  ==>
  begin
    switch home[l].txn
    case T_DEV_SNOOP:
      if dev_write then
        home[l].sf := SF_NONE;
        finish_dev_write();
      else
        home[l].sf := (home[l].snp_rsp_kind = RspS ? SF_S : SF_NONE);
        if home[l].snp_rsp_dirty then
          bank_install(l, (home[l].snp_rsp_kind = RspS ? B_S : B_M), true,
                       home[l].snp_rsp_data, true, false);
          finish_dev_read(home[l].bank_data);
        else
          home[l].txn := T_DEV_FILL;
        end;
      end;
    case T_SF_EVICT, T_PRB_SNOOP:
      home[l].sf := SF_NONE;
      if home[l].snp_rsp_dirty then
        write_back(l, home[l].snp_rsp_data);
      end;
      if home[l].txn = T_PRB_SNOOP then
        home[l].probe := PR_DONE;
      end;
    else
      error "snoop answer with no snoop outstanding";
    end;
    if home[l].txn != T_DEV_FILL then
      home[l].txn := T_IDLE;
    end;
    clear_snoop_rsp(l);
  end;

end;

-- flip slot

rule "flip slot takes the bank's request"
  bank_req & (flip = F_IDLE | (flip != F_SHOOT & !flip_to_dev))
==>
begin
  bank_req := false;
  if flip = F_IDLE then
    flip := F_READ;
    flip_to_dev := false;
    fence := true;
  end;
end;

rule "flip slot takes the software request"
  soft_req & (flip = F_IDLE | (flip != F_SHOOT & flip != F_REDRAIN & flip_to_dev = soft_to_dev))
==>
begin
  if flip = F_IDLE then
    flip := F_READ;
    flip_to_dev := soft_to_dev;
    fence := true;
  end;
  soft_req := false;
  undefine soft_to_dev;
end;

rule "flip reads the table"
  flip = F_READ
==>
begin
  if table_bias = flip_wanted() then
    end_flip();
  else
    flip := F_DRAIN;
    drain_waiting := true;
  end;
end;

-- Any table write may fail. A failed write leaves the table as it was, and the flip then drains
-- the page back the other way before the fence drops.
ruleset fails: boolean do
  rule "flip writes the table"
    flip = F_COMMIT
  ==>
  begin
    if fails then
      flip := F_REDRAIN;
      drain_waiting := true;
    else
      table_bias := flip_wanted();
      flip := F_SHOOT;
    end;
  end;
end;

-- The shootdown, the fence drop and the wake fall in one cycle.
rule "flip shoots the page down"
  flip = F_SHOOT
==>
begin
  end_flip();
end;

-- probe engine: flushes and drains one at a time, in the order they were asked for

rule "probe engine starts a drain"
  probe_kind = PK_NONE & drain_waiting
==>
begin
  probe_kind := PK_DRAIN;
  drain_waiting := false;
  for l: Line do
    home[l].probe := PR_SENT;
  end;
end;

rule "probe engine finishes"
  probe_kind != PK_NONE & forall l: Line do home[l].probe = PR_DONE end
==>
begin
  if probe_kind = PK_DRAIN then
    assert flip = F_DRAIN | flip = F_REDRAIN "drain done with no flip draining";
    if flip = F_DRAIN then
      flip := F_COMMIT;
    else
      end_flip();
    end;
  end;
  probe_kind := PK_NONE;
  for l: Line do
    home[l].probe := PR_IDLE;
  end;
end;

ruleset l: Line do

  -- A flip probe waits for an unparked transaction on its line and stays out of the line's chain.
  rule "bank takes a drain probe"
    probe_kind = PK_DRAIN & home[l].probe = PR_SENT & home[l].txn = T_IDLE
    & !host[l].snoop_valid
  ==>
  var
    to_dev: boolean;
  begin
    to_dev := drain_to_dev();
    if to_dev & home[l].sf != SF_NONE then
      send_snoop(l, BISnpInv, T_PRB_SNOOP);
    else
      if to_dev then
        home[l].sf := SF_NONE;
      end;
      home[l].probe := PR_DONE;
    end;
    if home[l].bank_state != B_I then
      home[l].bias_known := true;
      home[l].bias_dev := to_dev;
    end;
  end;

  -- A line probe of a flush also stays out of the chain, so it passes ops parked for a flip.
  rule "bank takes a flush probe"
    probe_kind = PK_FLUSH & home[l].probe = PR_SENT & home[l].txn = T_IDLE
  ==>
  begin
    if home[l].bank_state != B_I & home[l].bank_dirty then
      write_back(l, home[l].bank_data);
    end;
    if home[l].bank_state != B_I then
      bank_invalidate(l);
    end;
    home[l].probe := PR_IDLE;
    probe_kind := PK_NONE;
  end;

end;

-- properties

invariant "never writable on both sides"
  forall l: Line do
    ((host[l].state = H_E | host[l].state = H_M) -> home[l].bank_state = B_I)
    & ((home[l].bank_state = B_E | home[l].bank_state = B_M) -> host[l].state = H_I)
  end;

invariant "host copy is the last write"
  forall l: Line do
    host[l].state != H_I -> host[l].data = ghost[l]
  end;

invariant "bank copy is the last write"
  forall l: Line do
    home[l].bank_state != B_I -> home[l].bank_data = ghost[l]
  end;

invariant "snoop filter covers the host"
  forall l: Line do
    (host[l].state = H_S -> home[l].sf != SF_NONE)
    & ((host[l].state = H_E | host[l].state = H_M) -> home[l].sf = SF_E)
    & ((host[l].rsp_valid & host[l].rsp_kind = GO_E) -> home[l].sf = SF_E)
    & ((host[l].rsp_valid & host[l].rsp_kind = GO_S) -> home[l].sf != SF_NONE)
  end;

-- The table says device only when the host holds nothing of the page and nothing lists it.
invariant "a device-biased page is not held by the host"
  table_bias = BIAS_DEV
  -> forall l: Line do
       host[l].state = H_I & home[l].sf = SF_NONE
       & !(host[l].rsp_valid & host[l].rsp_kind != Cmp)
     end;

invariant "a known bias of a bank copy is the page's bias"
  forall l: Line do
    (home[l].bank_state != B_I & home[l].bias_known & flip = F_IDLE)
    -> (home[l].bias_dev = (table_bias = BIAS_DEV))
  end;

invariant "parked ops only under a flip or a flip request"
  forall l: Line do
    (home[l].host = HS_PARKED | home[l].host = HS_TRACKER)
    -> (flip != F_IDLE | bank_req)
  end
  & (dev_parked -> flip != F_IDLE);

invariant "bank dirty bit matches state"
  forall l: Line do
    (home[l].bank_state = B_M -> home[l].bank_dirty)
    & (home[l].bank_state = B_E -> !home[l].bank_dirty)
  end;

liveness "every request can finish"
  !dev_valid & flip = F_IDLE & probe_kind = PK_NONE & !bank_req & !soft_req
  & !drain_waiting
  & forall l: Line do
      !host[l].busy & home[l].txn = T_IDLE & home[l].host = HS_NONE
      & !host[l].rsp_valid & !host[l].snoop_valid & !home[l].snp_rsp_valid
      & !home[l].goack
    end;
