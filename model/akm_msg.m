-- Host-link message protocol of one home bank: two lines, one host agent, one device requester

const
  RSP_CREDITS: 3;
  SNOOP_DATA_CREDITS: 2;
  WRITE_DATA_CREDITS: 2;
  H2D_DATA_DEPTH: 4;
  D2H_DEPTH: 1;
  SF_WAYS: 1;
  MAIN_LINE: 0;

type
  -- Line 1 only competes for the snoop filter way: the host reads it and drops it clean.
  Line: 0..1;
  Val: scalarset(2);
  Half: 0..1;
  LineData: array[Half] of Val;

  HostState: enum {H_I, H_S, H_E, H_M};
  BankState: enum {B_I, B_S, B_E, B_M};
  SfState: enum {SF_NONE, SF_S, SF_E};
  Mask: enum {MASK_LO, MASK_HI, MASK_FULL};

  HostReq: enum {RdShared, RdOwn, WrLine, DirtyEvict, CleanEvict};
  HostRsp: enum {RspI, RspS, GoAck};
  DevRsp: enum {GO_S, GO_E, Cmp, GO_ERR};
  Snoop: enum {BISnpInv, BISnpData};
  DataKind: enum {WRITE_DATA, SNOOP_DATA};

  -- home transaction on a line, at most one at a time
  Txn: enum {T_IDLE, T_DEV_SNOOP, T_DEV_FILL, T_WRLINE_SNOOP, T_GO_HOLD, T_SF_EVICT};

  H2dRspMsg: record
    kind: HostRsp;
    line: Line;
    dirty: boolean;
  end;

  H2dDataMsg: record
    kind: DataKind;
    line: Line;
    data: LineData;
  end;

  D2hRspMsg: record
    kind: DevRsp;
    line: Line;
  end;

  D2hDataMsg: record
    line: Line;
    data: LineData;
  end;

  SnoopMsg: record
    kind: Snoop;
    line: Line;
  end;

  H2dRspChan: record
    count: 0..RSP_CREDITS;
    entry: array[0..RSP_CREDITS - 1] of H2dRspMsg;
  end;

  H2dDataChan: record
    count: 0..H2D_DATA_DEPTH;
    entry: array[0..H2D_DATA_DEPTH - 1] of H2dDataMsg;
  end;

  D2hRspChan: record
    count: 0..D2H_DEPTH;
    entry: array[0..D2H_DEPTH - 1] of D2hRspMsg;
  end;

  D2hDataChan: record
    count: 0..D2H_DEPTH;
    entry: array[0..D2H_DEPTH - 1] of D2hDataMsg;
  end;

  SnoopChan: record
    count: 0..D2H_DEPTH;
    entry: array[0..D2H_DEPTH - 1] of SnoopMsg;
  end;

  HostLine: record
    state: HostState;
    data: LineData;
    busy: boolean;
    req: HostReq;
    evict_data: LineData;
  end;

  HomeLine: record
    bank_state: BankState;
    bank_dirty: boolean;
    bank_data: LineData;
    sf: SfState;
    wb_valid: boolean;
    wb_data: LineData;
    mem: LineData;
    txn: Txn;

    -- outstanding snoop
    snoop_kind: Snoop;
    rsp_valid: boolean;
    rsp_kind: HostRsp;
    rsp_dirty: boolean;
    snoop_data_valid: boolean;
    snoop_data: LineData;

    -- parked host request and its write data
    host_valid: boolean;
    host_kind: HostReq;
    host_mask: Mask;
    write_valid: boolean;
    write_data: LineData;

    -- parked device request
    dev_valid: boolean;
    dev_write: boolean;
    dev_val: Val;
  end;

var
  host: array[Line] of HostLine;
  home: array[Line] of HomeLine;
  ghost: array[Line] of LineData;

  h2d_rsp: H2dRspChan;
  h2d_data: H2dDataChan;
  d2h_rsp: D2hRspChan;
  d2h_data: D2hDataChan;
  snoop_chan: SnoopChan;

  rsp_reserved: 0..RSP_CREDITS;
  snoop_data_reserved: 0..SNOOP_DATA_CREDITS;
  write_credits: 0..WRITE_DATA_CREDITS;

-- channel push and pop

-- The home takes every request off its channel at once into a slot per line, so a request goes straight to that slot.
procedure push_req(kind: HostReq; l: Line; mask: Mask);
begin
  if home[l].host_valid then
    error "second host request to a line";
  end;
  home[l].host_valid := true;
  home[l].host_kind := kind;
  if kind = WrLine then
    home[l].host_mask := mask;
  end;
end;

procedure push_h2d_rsp(kind: HostRsp; l: Line; dirty: boolean);
begin
  if h2d_rsp.count = RSP_CREDITS then
    error "host response sent without reserved space";
  end;
  h2d_rsp.entry[h2d_rsp.count].kind := kind;
  h2d_rsp.entry[h2d_rsp.count].line := l;
  if kind != GoAck then
    h2d_rsp.entry[h2d_rsp.count].dirty := dirty;
  end;
  h2d_rsp.count := h2d_rsp.count + 1;
end;

procedure pop_h2d_rsp();
var
  i: 0..RSP_CREDITS;
begin
  i := 1;
  while i < RSP_CREDITS do
    h2d_rsp.entry[i - 1] := h2d_rsp.entry[i];
    i := i + 1;
  end;
  undefine h2d_rsp.entry[RSP_CREDITS - 1];
  h2d_rsp.count := h2d_rsp.count - 1;
end;

procedure push_h2d_data(kind: DataKind; l: Line; data: LineData);
begin
  if h2d_data.count = H2D_DATA_DEPTH then
    error "host data sent without space";
  end;
  h2d_data.entry[h2d_data.count].kind := kind;
  h2d_data.entry[h2d_data.count].line := l;
  h2d_data.entry[h2d_data.count].data := data;
  h2d_data.count := h2d_data.count + 1;
end;

procedure pop_h2d_data();
var
  i: 0..H2D_DATA_DEPTH;
begin
  i := 1;
  while i < H2D_DATA_DEPTH do
    h2d_data.entry[i - 1] := h2d_data.entry[i];
    i := i + 1;
  end;
  undefine h2d_data.entry[H2D_DATA_DEPTH - 1];
  h2d_data.count := h2d_data.count - 1;
end;

procedure push_d2h_rsp(kind: DevRsp; l: Line);
begin
  assert d2h_rsp.count < D2H_DEPTH "device response channel overflow";
  d2h_rsp.entry[d2h_rsp.count].kind := kind;
  d2h_rsp.entry[d2h_rsp.count].line := l;
  d2h_rsp.count := d2h_rsp.count + 1;
end;

procedure pop_d2h_rsp();
var
  i: 0..D2H_DEPTH;
begin
  i := 1;
  while i < D2H_DEPTH do
    d2h_rsp.entry[i - 1] := d2h_rsp.entry[i];
    i := i + 1;
  end;
  undefine d2h_rsp.entry[D2H_DEPTH - 1];
  d2h_rsp.count := d2h_rsp.count - 1;
end;

procedure push_d2h_data(l: Line; data: LineData);
begin
  assert d2h_data.count < D2H_DEPTH "device data channel overflow";
  d2h_data.entry[d2h_data.count].line := l;
  d2h_data.entry[d2h_data.count].data := data;
  d2h_data.count := d2h_data.count + 1;
end;

procedure pop_d2h_data();
var
  i: 0..D2H_DEPTH;
begin
  i := 1;
  while i < D2H_DEPTH do
    d2h_data.entry[i - 1] := d2h_data.entry[i];
    i := i + 1;
  end;
  undefine d2h_data.entry[D2H_DEPTH - 1];
  d2h_data.count := d2h_data.count - 1;
end;

procedure push_snoop(kind: Snoop; l: Line);
begin
  assert snoop_chan.count < D2H_DEPTH "snoop channel overflow";
  snoop_chan.entry[snoop_chan.count].kind := kind;
  snoop_chan.entry[snoop_chan.count].line := l;
  snoop_chan.count := snoop_chan.count + 1;
end;

procedure pop_snoop();
var
  i: 0..D2H_DEPTH;
begin
  i := 1;
  while i < D2H_DEPTH do
    snoop_chan.entry[i - 1] := snoop_chan.entry[i];
    i := i + 1;
  end;
  undefine snoop_chan.entry[D2H_DEPTH - 1];
  snoop_chan.count := snoop_chan.count - 1;
end;

-- home helpers

function is_snoop_txn(t: Txn): boolean;
begin
  return t = T_DEV_SNOOP | t = T_WRLINE_SNOOP | t = T_SF_EVICT;
end;

function sf_used(): 0..2;
var
  n: 0..2;
begin
  n := 0;
  for l: Line do
    if home[l].sf != SF_NONE then
      n := n + 1;
    end;
  end;
  return n;
end;

function can_snoop(): boolean;
begin
  return rsp_reserved < RSP_CREDITS
       & snoop_data_reserved < SNOOP_DATA_CREDITS
       & snoop_chan.count < D2H_DEPTH;
end;

function can_grant(): boolean;
begin
  return rsp_reserved < RSP_CREDITS
       & d2h_rsp.count < D2H_DEPTH
       & d2h_data.count < D2H_DEPTH;
end;

-- Every snoop reserves room for its response and its data before it is sent.
procedure send_snoop(kind: Snoop; l: Line; t: Txn);
begin
  rsp_reserved := rsp_reserved + 1;
  snoop_data_reserved := snoop_data_reserved + 1;
  home[l].txn := t;
  home[l].snoop_kind := kind;
  push_snoop(kind, l);
end;

procedure clear_snoop(l: Line);
begin
  snoop_data_reserved := snoop_data_reserved - 1;
  undefine home[l].snoop_kind;
  home[l].rsp_valid := false;
  undefine home[l].rsp_kind;
  undefine home[l].rsp_dirty;
  home[l].snoop_data_valid := false;
  undefine home[l].snoop_data;
end;

procedure bank_invalidate(l: Line);
begin
  home[l].bank_state := B_I;
  undefine home[l].bank_dirty;
  undefine home[l].bank_data;
end;

procedure write_back(l: Line; data: LineData);
begin
  home[l].wb_valid := true;
  home[l].wb_data := data;
end;

-- data a miss reads below the bank, the write-back buffer first
function below_data(l: Line): LineData;
begin
  if home[l].wb_valid then
    return home[l].wb_data;
  else
    return home[l].mem;
  end;
end;

procedure finish_dev_read(l: Line; data: LineData);
begin
  if data != ghost[l] then
    error "device read returned stale data";
  end;
  home[l].dev_valid := false;
  undefine home[l].dev_write;
  undefine home[l].dev_val;
end;

procedure finish_dev_write(l: Line);
begin
  home[l].bank_state := B_M;
  home[l].bank_dirty := true;
  for h: Half do
    home[l].bank_data[h] := home[l].dev_val;
    ghost[l][h] := home[l].dev_val;
  end;
  home[l].dev_valid := false;
  undefine home[l].dev_write;
  undefine home[l].dev_val;
end;

procedure clear_host_slot(l: Line);
begin
  home[l].host_valid := false;
  undefine home[l].host_kind;
  undefine home[l].host_mask;
end;

procedure consume_write_data(l: Line);
begin
  home[l].write_valid := false;
  undefine home[l].write_data;
  write_credits := write_credits + 1;
end;

function mask_has(m: Mask; h: Half): boolean;
begin
  return m = MASK_FULL | (m = MASK_LO & h = 0) | (m = MASK_HI & h = 1);
end;

procedure merge_write(l: Line);
begin
  for h: Half do
    if mask_has(home[l].host_mask, h) then
      home[l].bank_data[h] := home[l].write_data[h];
      ghost[l][h] := home[l].write_data[h];
    end;
  end;
  home[l].bank_state := B_M;
  home[l].bank_dirty := true;
end;

-- start states

ruleset v: Val do
  startstate "reset"
  begin
    for l: Line do
      host[l].state := H_I;
      undefine host[l].data;
      host[l].busy := false;
      undefine host[l].req;
      undefine host[l].evict_data;

      home[l].bank_state := B_I;
      undefine home[l].bank_dirty;
      undefine home[l].bank_data;
      home[l].sf := SF_NONE;
      home[l].wb_valid := false;
      undefine home[l].wb_data;
      for h: Half do
        home[l].mem[h] := v;
        ghost[l][h] := v;
      end;
      home[l].txn := T_IDLE;
      undefine home[l].snoop_kind;
      home[l].rsp_valid := false;
      undefine home[l].rsp_kind;
      undefine home[l].rsp_dirty;
      home[l].snoop_data_valid := false;
      undefine home[l].snoop_data;
      home[l].host_valid := false;
      undefine home[l].host_kind;
      undefine home[l].host_mask;
      home[l].write_valid := false;
      undefine home[l].write_data;
      home[l].dev_valid := false;
      undefine home[l].dev_write;
      undefine home[l].dev_val;
    end;

    h2d_rsp.count := 0;
    undefine h2d_rsp.entry;
    h2d_data.count := 0;
    undefine h2d_data.entry;
    d2h_rsp.count := 0;
    undefine d2h_rsp.entry;
    d2h_data.count := 0;
    undefine d2h_data.entry;
    snoop_chan.count := 0;
    undefine snoop_chan.entry;

    rsp_reserved := 0;
    snoop_data_reserved := 0;
    write_credits := WRITE_DATA_CREDITS;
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
    push_req(RdShared, l, MASK_FULL);
  end;

  rule "host sends RdOwn"
    (host[l].state = H_I | host[l].state = H_S) & !host[l].busy
   
  ==>
  begin
    host[l].busy := true;
    host[l].req := RdOwn;
    push_req(RdOwn, l, MASK_FULL);
  end;

  -- Every write stores the value the line does not hold, so a lost write always shows.
  ruleset m: Mask; v: Val do
    rule "host sends WrLine"
      l = MAIN_LINE & m != MASK_HI & v != ghost[l][0] & host[l].state = H_I & !host[l].busy
      & write_credits > 0
    ==>
    var
      data: LineData;
    begin
      for h: Half do
        if mask_has(m, h) then
          data[h] := v;
        else
          undefine data[h];
        end;
      end;
      host[l].busy := true;
      host[l].req := WrLine;
      write_credits := write_credits - 1;
      push_req(WrLine, l, m);
      push_h2d_data(WRITE_DATA, l, data);
    end;
  end;

  rule "host sends CleanEvict"
    (host[l].state = H_S | host[l].state = H_E) & !host[l].busy
   
  ==>
  begin
    host[l].state := H_I;
    undefine host[l].data;
    host[l].busy := true;
    host[l].req := CleanEvict;
    push_req(CleanEvict, l, MASK_FULL);
  end;

  rule "host sends DirtyEvict"
    host[l].state = H_M & !host[l].busy
    & write_credits > 0
  ==>
  begin
    host[l].evict_data := host[l].data;
    host[l].state := H_I;
    undefine host[l].data;
    host[l].busy := true;
    host[l].req := DirtyEvict;
    write_credits := write_credits - 1;
    push_req(DirtyEvict, l, MASK_FULL);
    push_h2d_data(WRITE_DATA, l, host[l].evict_data);
  end;

  rule "host drops a clean line"
    (host[l].state = H_S | host[l].state = H_E) & !host[l].busy
  ==>
  begin
    host[l].state := H_I;
    undefine host[l].data;
  end;

  ruleset v: Val do
    rule "host stores"
      l = MAIN_LINE & host[l].state = H_E & v != ghost[l][0]
    ==>
    begin
      host[l].state := H_M;
      for h: Half do
        host[l].data[h] := v;
      end;
      ghost[l] := host[l].data;
    end;
  end;

end;

-- The host answers the snoop at the head at once, whatever its own requests are doing.
rule "host answers snoop"
  snoop_chan.count > 0
==>
var
  l: Line;
  kind: Snoop;
begin
  l := snoop_chan.entry[0].line;
  kind := snoop_chan.entry[0].kind;
  pop_snoop();

  if host[l].busy & host[l].req = DirtyEvict then
    assert host[l].state = H_I "host holds a line it is evicting";
    push_h2d_rsp(RspI, l, true);
    push_h2d_data(SNOOP_DATA, l, host[l].evict_data);
  elsif host[l].state = H_M then
    if kind = BISnpInv then
      push_h2d_rsp(RspI, l, true);
      push_h2d_data(SNOOP_DATA, l, host[l].data);
      host[l].state := H_I;
      undefine host[l].data;
    else
      push_h2d_rsp(RspS, l, true);
      push_h2d_data(SNOOP_DATA, l, host[l].data);
      host[l].state := H_S;
    end;
  elsif host[l].state = H_I then
    push_h2d_rsp(RspI, l, false);
  elsif kind = BISnpInv then
    push_h2d_rsp(RspI, l, false);
    host[l].state := H_I;
    undefine host[l].data;
  else
    push_h2d_rsp(RspS, l, false);
    host[l].state := H_S;
  end;
end;

-- GO and its data beat leave the home in the same cycle, so both heads are present.
rule "host takes response"
  d2h_rsp.count > 0
==>
var
  l: Line;
  kind: DevRsp;
begin
  l := d2h_rsp.entry[0].line;
  kind := d2h_rsp.entry[0].kind;
  pop_d2h_rsp();

  if !host[l].busy then
    error "response for a line with no host request";
  end;

  switch kind
  case GO_S, GO_E:
    if d2h_data.count = 0 then
      error "GO without its data beat";
    end;
    if d2h_data.entry[0].line != l then
      error "GO data beat for another line";
    end;
    if host[l].req != RdShared & host[l].req != RdOwn then
      error "GO for a request that takes no grant";
    end;
    if kind = GO_S & host[l].req = RdOwn then
      error "GO_S for RdOwn";
    end;
    host[l].data := d2h_data.entry[0].data;
    pop_d2h_data();
    if host[l].data != ghost[l] then
      error "host read returned stale data";
    end;
    host[l].state := (kind = GO_S ? H_S : H_E);
    push_h2d_rsp(GoAck, l, false);
  case Cmp:
    if host[l].req != WrLine & host[l].req != DirtyEvict
       & host[l].req != CleanEvict then
      error "Cmp for a read";
    end;
    undefine host[l].evict_data;
  case GO_ERR:
    if host[l].req = DirtyEvict | host[l].req = CleanEvict then
      error "GO_ERR for an eviction";
    end;
    host[l].state := H_I;
    undefine host[l].data;
  end;

  host[l].busy := false;
  undefine host[l].req;
end;

-- home: channel intake

rule "home takes host response"
  h2d_rsp.count > 0
==>
var
  l: Line;
begin
  l := h2d_rsp.entry[0].line;
  if h2d_rsp.entry[0].kind = GoAck then
    if home[l].txn != T_GO_HOLD then
      error "GoAck with no grant held";
    end;
    home[l].txn := T_IDLE;
  else
    if !is_snoop_txn(home[l].txn) | home[l].rsp_valid then
      error "snoop response with no snoop outstanding";
    end;
    if h2d_rsp.entry[0].kind = RspS & home[l].snoop_kind = BISnpInv then
      error "RspS to BISnpInv";
    end;
    home[l].rsp_valid := true;
    home[l].rsp_kind := h2d_rsp.entry[0].kind;
    home[l].rsp_dirty := h2d_rsp.entry[0].dirty;
  end;
  rsp_reserved := rsp_reserved - 1;
  pop_h2d_rsp();
end;

rule "home takes host data"
  h2d_data.count > 0
==>
var
  l: Line;
begin
  l := h2d_data.entry[0].line;
  if h2d_data.entry[0].kind = WRITE_DATA then
    if home[l].write_valid then
      error "second write data to a line";
    end;
    home[l].write_valid := true;
    home[l].write_data := h2d_data.entry[0].data;
  else
    if !is_snoop_txn(home[l].txn) | home[l].snoop_data_valid then
      error "snoop data with no snoop outstanding";
    end;
    home[l].snoop_data_valid := true;
    home[l].snoop_data := h2d_data.entry[0].data;
  end;
  pop_h2d_data();
end;

-- home: bank and buffers

ruleset l: Line do

  rule "bank evicts a dirty line"
    home[l].txn = T_IDLE & home[l].bank_state != B_I & home[l].bank_dirty
  ==>
  begin
    write_back(l, home[l].bank_data);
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

  -- device requester

  rule "device sends read"
    l = MAIN_LINE & forall k: Line do !home[k].dev_valid end
  ==>
  begin
    home[l].dev_valid := true;
    home[l].dev_write := false;
  end;

  ruleset v: Val do
    rule "device sends write"
      l = MAIN_LINE & v != ghost[l][0] & forall k: Line do !home[k].dev_valid end
    ==>
    begin
      home[l].dev_valid := true;
      home[l].dev_write := true;
      home[l].dev_val := v;
    end;
  end;

  rule "home serves device read"
    home[l].dev_valid & !home[l].dev_write & home[l].txn = T_IDLE
    & (home[l].bank_state != B_I | home[l].sf != SF_E | can_snoop())
  ==>
  begin
    if home[l].bank_state != B_I then
      finish_dev_read(l, home[l].bank_data);
    elsif home[l].sf = SF_E then
      send_snoop(BISnpData, l, T_DEV_SNOOP);
    else
      home[l].txn := T_DEV_FILL;
    end;
  end;

  rule "home serves device write"
    home[l].dev_valid & home[l].dev_write & home[l].txn = T_IDLE
    & (home[l].bank_state = B_E | home[l].bank_state = B_M
       | home[l].sf = SF_NONE | can_snoop())
  ==>
  begin
    if home[l].bank_state = B_E | home[l].bank_state = B_M
       | home[l].sf = SF_NONE then
      finish_dev_write(l);
    else
      send_snoop(BISnpInv, l, T_DEV_SNOOP);
    end;
  end;

  ruleset fail: boolean do
    rule "fill returns"
      home[l].txn = T_DEV_FILL & (!fail | !home[l].wb_valid)
    ==>
    begin
      if fail then
        home[l].dev_valid := false;
        undefine home[l].dev_write;
        undefine home[l].dev_val;
      else
        home[l].bank_data := below_data(l);
        home[l].bank_state := (home[l].sf = SF_NONE ? B_E : B_S);
        home[l].bank_dirty := false;
        finish_dev_read(l, home[l].bank_data);
      end;
      home[l].txn := T_IDLE;
    end;
  end;

  -- snoop completion

  rule "snoop completes"
    is_snoop_txn(home[l].txn) & home[l].rsp_valid
    & (!home[l].rsp_dirty | home[l].snoop_data_valid)
  ==>
  begin
    if home[l].snoop_data_valid & !home[l].rsp_dirty then
      error "snoop data without the dirty flag";
    end;

    switch home[l].txn
    case T_DEV_SNOOP:
      if home[l].dev_write then
        home[l].sf := SF_NONE;
        finish_dev_write(l);
        home[l].txn := T_IDLE;
      else
        home[l].sf := (home[l].rsp_kind = RspS ? SF_S : SF_NONE);
        if home[l].rsp_dirty then
          home[l].bank_data := home[l].snoop_data;
          home[l].bank_dirty := true;
          home[l].bank_state := (home[l].rsp_kind = RspS ? B_S : B_M);
          finish_dev_read(l, home[l].bank_data);
          home[l].txn := T_IDLE;
        else
          home[l].txn := T_DEV_FILL;
        end;
      end;
    case T_WRLINE_SNOOP:
      home[l].sf := SF_NONE;
      if home[l].rsp_dirty then
        home[l].bank_data := home[l].snoop_data;
        home[l].bank_dirty := true;
        home[l].bank_state := B_M;
      end;
      home[l].txn := T_IDLE;
    case T_SF_EVICT:
      home[l].sf := SF_NONE;
      if home[l].rsp_dirty then
        write_back(l, home[l].snoop_data);
      end;
      home[l].txn := T_IDLE;
    end;

    clear_snoop(l);
  end;

  -- host requests

  ruleset fail: boolean do
    rule "home grants RdShared"
      home[l].host_valid & home[l].host_kind = RdShared & home[l].txn = T_IDLE
      & (home[l].sf != SF_NONE | sf_used() < SF_WAYS) & can_grant()
      & (!fail | (home[l].bank_state = B_I & !home[l].wb_valid))
    ==>
    var
      data: LineData;
    begin
      if fail then
        push_d2h_rsp(GO_ERR, l);
      else
        if home[l].bank_state != B_I then
          data := home[l].bank_data;
          home[l].bank_state := B_S;
        else
          data := below_data(l);
        end;
        home[l].sf := SF_S;
        rsp_reserved := rsp_reserved + 1;
        push_d2h_rsp(GO_S, l);
        push_d2h_data(l, data);
        home[l].txn := T_GO_HOLD;
      end;
      clear_host_slot(l);
    end;

    -- GO_E is clean and the host may drop it silently, so dirty bank data goes to the write-back buffer first.
    rule "home grants RdOwn"
      home[l].host_valid & home[l].host_kind = RdOwn & home[l].txn = T_IDLE
      & (home[l].sf != SF_NONE | sf_used() < SF_WAYS) & can_grant()
      & (!fail | (home[l].bank_state = B_I & !home[l].wb_valid))
    ==>
    var
      data: LineData;
    begin
      if fail then
        push_d2h_rsp(GO_ERR, l);
      else
        if home[l].bank_state != B_I then
          data := home[l].bank_data;
          if home[l].bank_dirty then
            write_back(l, home[l].bank_data);
          end;
          bank_invalidate(l);
        else
          data := below_data(l);
        end;
        home[l].sf := SF_E;
        rsp_reserved := rsp_reserved + 1;
        push_d2h_rsp(GO_E, l);
        push_d2h_data(l, data);
        home[l].txn := T_GO_HOLD;
      end;
      clear_host_slot(l);
    end;

    rule "home merges WrLine"
      home[l].host_valid & home[l].host_kind = WrLine & home[l].txn = T_IDLE
      & home[l].write_valid & home[l].sf = SF_NONE & d2h_rsp.count < D2H_DEPTH
      & (!fail | (home[l].bank_state = B_I & !home[l].wb_valid
                  & home[l].host_mask != MASK_FULL))
    ==>
    begin
      if fail then
        push_d2h_rsp(GO_ERR, l);
      else
        if home[l].bank_state = B_I & home[l].host_mask != MASK_FULL then
          home[l].bank_data := below_data(l);
        end;
        merge_write(l);
        push_d2h_rsp(Cmp, l);
      end;
      consume_write_data(l);
      clear_host_slot(l);
    end;
  end;

  rule "home snoops for WrLine"
    home[l].host_valid & home[l].host_kind = WrLine & home[l].txn = T_IDLE
    & home[l].write_valid & home[l].sf != SF_NONE & can_snoop()
  ==>
  begin
    send_snoop(BISnpInv, l, T_WRLINE_SNOOP);
  end;

  -- A DirtyEvict whose line was taken by a snoop is completed and dropped.
  rule "home takes DirtyEvict"
    home[l].host_valid & home[l].host_kind = DirtyEvict & home[l].txn = T_IDLE
    & home[l].write_valid & d2h_rsp.count < D2H_DEPTH
  ==>
  begin
    if home[l].sf = SF_E then
      assert home[l].bank_state = B_I "bank valid under a host owner";
      write_back(l, home[l].write_data);
      home[l].sf := SF_NONE;
    end;
    push_d2h_rsp(Cmp, l);
    consume_write_data(l);
    clear_host_slot(l);
  end;

  rule "home takes CleanEvict"
    home[l].host_valid & home[l].host_kind = CleanEvict & home[l].txn = T_IDLE
    & d2h_rsp.count < D2H_DEPTH
  ==>
  begin
    home[l].sf := SF_NONE;
    push_d2h_rsp(Cmp, l);
    clear_host_slot(l);
  end;

end;

-- A full snoop filter set back-invalidates a victim that has nothing in flight.
ruleset l: Line; victim: Line do
  rule "snoop filter evicts"
    l != victim & home[l].host_valid & home[l].txn = T_IDLE
    & (home[l].host_kind = RdShared | home[l].host_kind = RdOwn)
    & home[l].sf = SF_NONE & sf_used() = SF_WAYS
    & home[victim].sf != SF_NONE & home[victim].txn = T_IDLE & can_snoop()
  ==>
  begin
    send_snoop(BISnpInv, victim, T_SF_EVICT);
  end;
end;

-- properties

invariant "never writable on both sides"
  forall l: Line do
    (host[l].state = H_E | host[l].state = H_M)
    -> home[l].bank_state = B_I
  end;

invariant "bank writable only when the host holds nothing"
  forall l: Line do
    (home[l].bank_state = B_E | home[l].bank_state = B_M)
    -> host[l].state = H_I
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
  end;

invariant "snoop filter capacity"
  sf_used() <= SF_WAYS;

invariant "bank dirty bit matches state"
  forall l: Line do
    (home[l].bank_state = B_M -> home[l].bank_dirty)
    & (home[l].bank_state = B_E -> !home[l].bank_dirty)
  end;

liveness "every transaction can finish"
  h2d_rsp.count = 0 & h2d_data.count = 0
  & d2h_rsp.count = 0 & d2h_data.count = 0 & snoop_chan.count = 0
  & forall l: Line do
      !host[l].busy & home[l].txn = T_IDLE & !home[l].host_valid
      & !home[l].dev_valid
    end;
