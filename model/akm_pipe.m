-- One bank pipeline, cycle by cycle: arbitrate, tag and snoop filter read, decide

const
  MSHRS: 2;
  REPLAY_SHARED: 2;
  REPLAY_DEPTH: 3;
  DEV_DEPTH: 1;
  SF_WAYS: 1;
  MAIN_LINE: 0;

type
  -- Line 1 takes only port reads and clean host ownership, so that it competes for the way, the MSHRs and the snoop filter.
  Line: 0..1;
  Val: scalarset(2);
  MshrId: 0..MSHRS - 1;
  ReplayIdx: 0..REPLAY_DEPTH - 1;

  Source: enum {SRC_DEV, SRC_HOST, SRC_PROBE};
  Op: enum {OP_READ, OP_WRITE, OP_RDOWN, OP_FLUSH};
  WayState: enum {W_E, W_M, W_FILL};
  HostState: enum {H_I, H_E, H_M};
  WbState: enum {WB_EMPTY, WB_PENDING, WB_ISSUED};
  MshrWait: enum {WAIT_SNOOP, WAIT_MEM};
  ReplayState: enum {RP_WAIT, RP_READY, RP_ISSUED};

  Request: record
    src: Source;
    op: Op;
    line: Line;
    val: Val;
    seq: boolean;
    replay: boolean;
  end;

  Stage: record
    valid: boolean;
    req: Request;
  end;

  Way: record
    valid: boolean;
    line: Line;
    state: WayState;
    data: Val;
  end;

  Mshr: record
    valid: boolean;
    line: Line;
    op: Op;
    val: Val;
    wait: MshrWait;
    merged: boolean;
    merged_op: Op;
    merged_val: Val;
  end;

  ReplayEntry: record
    valid: boolean;
    req: Request;
    state: ReplayState;
  end;

  WbEntry: record
    state: WbState;
    data: Val;
  end;

  Tracker: record
    valid: boolean;
    line: Line;
    rsp: boolean;
    data_valid: boolean;
    data: Val;
  end;

  HostLine: record
    state: HostState;
    data: Val;
    snooped: boolean;
    own_pending: boolean;
    go_pending: boolean;
    go_data: Val;
  end;

  DevQueue: record
    count: 0..DEV_DEPTH;
    entry: array[0..DEV_DEPTH - 1] of Request;
  end;

var
  -- pipeline registers
  tag_stage: Stage;
  decide_stage: Stage;

  -- bank tables
  way: Way;
  mshr: array[MshrId] of Mshr;
  replay: array[ReplayIdx] of ReplayEntry;
  wb: array[Line] of WbEntry;
  sf: array[Line] of boolean;
  tracker: Tracker;
  hold: array[Line] of boolean;
  mem: array[Line] of Val;

  -- requesters
  dev_queue: DevQueue;
  dev_issue_seq: array[Line] of boolean;
  dev_perform_seq: array[Line] of boolean;
  host: array[Line] of HostLine;
  host_req: Stage;
  probe_req: Stage;
  probe_sent: boolean;

  ghost: array[Line] of Val;

-- helpers

function replay_count_shared(): 0..REPLAY_DEPTH;
var
  n: 0..REPLAY_DEPTH;
begin
  n := 0;
  for i: ReplayIdx do
    if replay[i].valid & replay[i].req.src != SRC_PROBE then
      n := n + 1;
    end;
  end;
  return n;
end;

function probe_in_replay(): boolean;
begin
  return exists i: ReplayIdx do
    replay[i].valid & replay[i].req.src = SRC_PROBE
  end;
end;

-- a new request from a port or the host holds a shared replay entry from arbitration to decide
function stage_reserves(s: Stage): boolean;
begin
  return s.valid & !s.req.replay & s.req.src != SRC_PROBE;
end;

function shared_replay_free(): boolean;
var
  used: 0..REPLAY_DEPTH + 2;
begin
  used := replay_count_shared();
  if stage_reserves(tag_stage) then
    used := used + 1;
  end;
  if stage_reserves(decide_stage) then
    used := used + 1;
  end;
  return used < REPLAY_SHARED;
end;

function way_holds(l: Line): boolean;
begin
  return way.valid & way.line = l & way.state != W_FILL;
end;

function way_fill_for(l: Line): boolean;
begin
  return way.valid & way.line = l & way.state = W_FILL;
end;

function mshr_on(l: Line): boolean;
begin
  return exists m: MshrId do mshr[m].valid & mshr[m].line = l end;
end;

function mshr_free(): boolean;
begin
  return exists m: MshrId do !mshr[m].valid end;
end;

function sf_used(): 0..2;
var
  n: 0..2;
begin
  n := 0;
  for l: Line do
    if sf[l] then
      n := n + 1;
    end;
  end;
  return n;
end;

function line_busy(l: Line): boolean;
begin
  return hold[l] | (tracker.valid & tracker.line = l);
end;

-- Is there a replay entry for line l older than position limit (REPLAY_DEPTH means any)?
function older_replay(l: Line; limit: 0..REPLAY_DEPTH): boolean;
begin
  return exists i: ReplayIdx do
    i < limit & replay[i].valid & replay[i].req.line = l
  end;
end;

function same_request(a: Request; b: Request): boolean;
begin
  if a.src != b.src | a.op != b.op | a.line != b.line then
    return false;
  elsif a.op = OP_WRITE then
    return a.val = b.val & a.seq = b.seq;
  else
    return true;
  end;
end;

function replay_position(r: Request): 0..REPLAY_DEPTH;
var
  pos: 0..REPLAY_DEPTH;
begin
  pos := REPLAY_DEPTH;
  for i: ReplayIdx do
    if pos = REPLAY_DEPTH & replay[i].valid & replay[i].state = RP_ISSUED
       & same_request(replay[i].req, r) then
      pos := i;
    end;
  end;
  return pos;
end;

procedure compact_replay();
begin
  for pass: ReplayIdx do
    for i: ReplayIdx do
      if i < REPLAY_DEPTH - 1 then
        if !replay[i].valid & replay[i + 1].valid then
          replay[i] := replay[i + 1];
          replay[i + 1].valid := false;
          undefine replay[i + 1].req;
          undefine replay[i + 1].state;
        end;
      end;
    end;
  end;
end;

procedure remove_replay(pos: ReplayIdx);
begin
  replay[pos].valid := false;
  undefine replay[pos].req;
  undefine replay[pos].state;
  compact_replay();
end;

-- wake the oldest waiting entry of a line
procedure wake(l: Line);
var
  done: boolean;
begin
  done := false;
  for i: ReplayIdx do
    if !done & replay[i].valid & replay[i].state = RP_WAIT
       & replay[i].req.line = l then
      replay[i].state := RP_READY;
      done := true;
    end;
  end;
end;

-- Every event wakes one entry per line, because a request may wait on another line's victim, MSHR or snoop filter entry.

procedure wake_all();
begin
  for l: Line do
    wake(l);
  end;
end;

procedure park(r: Request; pos: 0..REPLAY_DEPTH);
var
  placed: boolean;
begin
  if pos < REPLAY_DEPTH then
    replay[pos].state := RP_WAIT;
  else
    placed := false;
    for i: ReplayIdx do
      if !placed & !replay[i].valid then
        replay[i].valid := true;
        replay[i].req := r;
        replay[i].req.replay := true;
        replay[i].state := RP_WAIT;
        placed := true;
      end;
    end;
    assert placed "replay queue overflow";
  end;
end;

-- A retiring replay wakes the next entry of its line, which no other event may ever wake.
procedure retire(pos: 0..REPLAY_DEPTH);
var
  l: Line;
begin
  if pos < REPLAY_DEPTH then
    l := replay[pos].req.line;
    remove_replay(pos);
    wake(l);
  end;
end;

procedure check_write_order(r: Request);
begin
  if r.seq != dev_perform_seq[r.line] then
    error "same-ID writes to a line performed out of order";
  end;
  dev_perform_seq[r.line] := !dev_perform_seq[r.line];
end;

procedure check_read(l: Line; v: Val);
begin
  if v != ghost[l] then
    error "read returned stale data";
  end;
end;

procedure pop_dev();
var
  i: 0..DEV_DEPTH;
begin
  i := 1;
  while i < DEV_DEPTH do
    dev_queue.entry[i - 1] := dev_queue.entry[i];
    i := i + 1;
  end;
  undefine dev_queue.entry[DEV_DEPTH - 1];
  dev_queue.count := dev_queue.count - 1;
end;

-- Victim handling for a miss into the one way of the set. Returns false when the victim must wait.
function victim_ready(): boolean;
begin
  if !way.valid then
    return true;
  elsif way.state = W_FILL then
    return false;
  elsif way.state = W_M & wb[way.line].state = WB_ISSUED then
    return false;
  else
    return true;
  end;
end;

procedure evict_victim();
begin
  if way.valid then
    if way.state = W_M then
      wb[way.line].state := WB_PENDING;
      wb[way.line].data := way.data;
    end;
    way.valid := false;
    undefine way.line;
    undefine way.state;
    undefine way.data;
  end;
end;

procedure install(l: Line; s: WayState; v: Val);
begin
  way.valid := true;
  way.line := l;
  way.state := s;
  way.data := v;
end;

procedure reserve_way(l: Line);
begin
  way.valid := true;
  way.line := l;
  way.state := W_FILL;
  undefine way.data;
end;

procedure free_mshr(m: MshrId);
begin
  undefine mshr[m];
  mshr[m].valid := false;
end;

procedure alloc_mshr(r: Request; w: MshrWait);
var
  placed: boolean;
begin
  placed := false;
  for m: MshrId do
    if !placed & !mshr[m].valid then
      mshr[m].valid := true;
      mshr[m].line := r.line;
      mshr[m].op := r.op;
      if r.op = OP_WRITE then
        mshr[m].val := r.val;
      end;
      mshr[m].wait := w;
      mshr[m].merged := false;
      placed := true;
    end;
  end;
  assert placed "no free MSHR";
end;

procedure grant_host(l: Line; v: Val);
begin
  sf[l] := true;
  hold[l] := true;
  host[l].go_pending := true;
  host[l].go_data := v;
end;

-- install a read miss and apply the request merged behind it
procedure fill_line(m: MshrId; v: Val);
var
  l: Line;
begin
  l := mshr[m].line;
  way.state := W_E;
  way.data := v;
  check_read(l, way.data);
  if mshr[m].merged then
    if mshr[m].merged_op = OP_WRITE then
      way.state := W_M;
      way.data := mshr[m].merged_val;
      ghost[l] := mshr[m].merged_val;
    else
      check_read(l, way.data);
    end;
  end;
  free_mshr(m);
end;

-- decide stage

procedure decide(r: Request);
var
  pos: 0..REPLAY_DEPTH;
  l: Line;
  m: MshrId;
  other: Line;
  found: boolean;
begin
  l := r.line;
  if r.replay then
    pos := replay_position(r);
    assert pos < REPLAY_DEPTH "replayed request lost its entry";
  else
    pos := REPLAY_DEPTH;
  end;

  if older_replay(l, pos) | line_busy(l) then
    park(r, pos);
    return;
  end;

  switch r.op
  case OP_READ, OP_WRITE:
    if mshr_on(l) then
      found := false;
      for k: MshrId do
        if mshr[k].valid & mshr[k].line = l then
          m := k;
          found := true;
        end;
      end;
      if mshr[m].op != OP_RDOWN & !mshr[m].merged then
        mshr[m].merged := true;
        mshr[m].merged_op := r.op;
        if r.op = OP_WRITE then
          mshr[m].merged_val := r.val;
          check_write_order(r);
        end;
        retire(pos);
      else
        park(r, pos);
      end;
    elsif way_holds(l) then
      if r.op = OP_READ then
        check_read(l, way.data);
      else
        check_write_order(r);
        way.state := W_M;
        way.data := r.val;
        ghost[l] := r.val;
      end;
      retire(pos);
    elsif !victim_ready() | (!mshr_free() & (sf[l] | (r.op = OP_READ & wb[l].state = WB_EMPTY))) then
      park(r, pos);
    else
      evict_victim();
      if sf[l] then
        alloc_mshr(r, WAIT_SNOOP);
        reserve_way(l);
        host[l].snooped := true;
        if r.op = OP_WRITE then
          check_write_order(r);
        end;
      elsif wb[l].state != WB_EMPTY then
        if r.op = OP_READ then
          install(l, W_E, wb[l].data);
          check_read(l, way.data);
        else
          check_write_order(r);
          install(l, W_M, r.val);
          ghost[l] := r.val;
        end;
      elsif r.op = OP_WRITE then
        check_write_order(r);
        install(l, W_M, r.val);
        ghost[l] := r.val;
      else
        alloc_mshr(r, WAIT_MEM);
        reserve_way(l);
      end;
      retire(pos);
    end;

  case OP_RDOWN:
    if mshr_on(l) then
      park(r, pos);
      return;
    end;
    if !sf[l] & sf_used() = SF_WAYS then
      -- back-invalidate the other line if it is quiet, and wait for the room
      for k: Line do
        if k != l then
          other := k;
        end;
      end;
      if !tracker.valid & !line_busy(other) & !mshr_on(other) then
        tracker.valid := true;
        tracker.line := other;
        tracker.rsp := false;
        tracker.data_valid := false;
        host[other].snooped := true;
      end;
      park(r, pos);
      return;
    end;
    if way_holds(l) then
      if way.state = W_M & wb[l].state = WB_ISSUED then
        park(r, pos);
        return;
      end;
      grant_host(l, way.data);
      evict_victim();
    elsif wb[l].state != WB_EMPTY then
      grant_host(l, wb[l].data);
    elsif mshr_free() then
      -- the snoop filter entry is taken at decide, so a later request sees the set full
      sf[l] := true;
      alloc_mshr(r, WAIT_MEM);
    else
      park(r, pos);
      return;
    end;
    host_req.valid := false;
    undefine host_req.req;
    retire(pos);

  case OP_FLUSH:
    if mshr_on(l) then
      park(r, pos);
      return;
    end;
    if way_holds(l) then
      if way.state = W_M & wb[l].state = WB_ISSUED then
        park(r, pos);
        return;
      end;
      evict_victim();
    end;
    probe_req.valid := false;
    undefine probe_req.req;
    retire(pos);
  end;
end;

-- one clock: decide, then shift, then take the arbiter's pick

procedure clock(pick: Stage);
var
  r: Request;
begin
  if decide_stage.valid then
    r := decide_stage.req;
    decide(r);
  end;
  decide_stage := tag_stage;
  tag_stage := pick;
  if !decide_stage.valid then
    undefine decide_stage.req;
  end;
  if !tag_stage.valid then
    undefine tag_stage.req;
  end;
end;

function host_or_probe_parked(src: Source): boolean;
begin
  return exists i: ReplayIdx do replay[i].valid & replay[i].req.src = src end
       | (tag_stage.valid & tag_stage.req.src = src)
       | (decide_stage.valid & decide_stage.req.src = src);
end;

ruleset v: Val do
  startstate "reset"
  begin
    tag_stage.valid := false;
    undefine tag_stage.req;
    decide_stage.valid := false;
    undefine decide_stage.req;
    way.valid := false;
    undefine way.line;
    undefine way.state;
    undefine way.data;
    for m: MshrId do
      undefine mshr[m];
      mshr[m].valid := false;
    end;
    for i: ReplayIdx do
      replay[i].valid := false;
      undefine replay[i].req;
      undefine replay[i].state;
    end;
    for l: Line do
      wb[l].state := WB_EMPTY;
      undefine wb[l].data;
      sf[l] := false;
      hold[l] := false;
      mem[l] := v;
      ghost[l] := v;
      dev_issue_seq[l] := false;
      dev_perform_seq[l] := false;
      host[l].state := H_I;
      undefine host[l].data;
      host[l].snooped := false;
      host[l].own_pending := false;
      host[l].go_pending := false;
      undefine host[l].go_data;
    end;
    undefine tracker;
    tracker.valid := false;
    dev_queue.count := 0;
    undefine dev_queue.entry;
    host_req.valid := false;
    undefine host_req.req;
    probe_req.valid := false;
    undefine probe_req.req;
    probe_sent := false;
  end;
end;

-- clock rules, one per arbiter choice

function port_ready(): boolean;
begin
  return dev_queue.count > 0 & shared_replay_free();
end;

function host_ready(): boolean;
begin
  return host_req.valid & !host_or_probe_parked(SRC_HOST) & shared_replay_free();
end;

function probe_ready(): boolean;
begin
  return probe_req.valid & !host_or_probe_parked(SRC_PROBE);
end;

function replay_ready(): boolean;
begin
  return exists i: ReplayIdx do replay[i].valid & replay[i].state = RP_READY end;
end;

-- The arbiter never idles while a source is ready.
rule "cycle, nothing picked"
  (tag_stage.valid | decide_stage.valid)
  & !port_ready() & !host_ready() & !probe_ready() & !replay_ready()
==>
var
  pick: Stage;
begin
  pick.valid := false;
  clock(pick);
end;

rule "cycle, port picked"
  port_ready()
==>
var
  pick: Stage;
begin
  pick.valid := true;
  pick.req := dev_queue.entry[0];
  pop_dev();
  clock(pick);
end;

rule "cycle, host picked"
  host_ready()
==>
var
  pick: Stage;
begin
  pick := host_req;
  clock(pick);
end;

rule "cycle, probe picked"
  probe_ready()
==>
var
  pick: Stage;
begin
  pick := probe_req;
  clock(pick);
end;

-- The oldest ready entry goes back in, and it keeps its place in the queue until it decides again.
rule "cycle, replay picked"
  replay_ready()
==>
var
  pick: Stage;
  chosen: boolean;
begin
  chosen := false;
  for i: ReplayIdx do
    if !chosen & replay[i].valid & replay[i].state = RP_READY then
      pick.valid := true;
      pick.req := replay[i].req;
      replay[i].state := RP_ISSUED;
      chosen := true;
    end;
  end;
  clock(pick);
end;

-- requesters

ruleset l: Line do

  rule "port sends read"
    l = MAIN_LINE & dev_queue.count < DEV_DEPTH
  ==>
  begin
    dev_queue.entry[dev_queue.count].src := SRC_DEV;
    dev_queue.entry[dev_queue.count].op := OP_READ;
    dev_queue.entry[dev_queue.count].line := l;
    dev_queue.entry[dev_queue.count].replay := false;
    dev_queue.count := dev_queue.count + 1;
  end;

  -- Every write stores the value the line does not hold, so a lost write always shows.
  ruleset v: Val do
    rule "port sends write"
      l = MAIN_LINE & dev_queue.count < DEV_DEPTH & v != ghost[l]
    ==>
    begin
      dev_queue.entry[dev_queue.count].src := SRC_DEV;
      dev_queue.entry[dev_queue.count].op := OP_WRITE;
      dev_queue.entry[dev_queue.count].line := l;
      dev_queue.entry[dev_queue.count].val := v;
      dev_queue.entry[dev_queue.count].seq := dev_issue_seq[l];
      dev_queue.entry[dev_queue.count].replay := false;
      dev_issue_seq[l] := !dev_issue_seq[l];
      dev_queue.count := dev_queue.count + 1;
    end;
  end;

  rule "host sends RdOwn"
    !host_req.valid & host[l].state = H_I & !host[l].own_pending
  ==>
  begin
    host[l].own_pending := true;
    host_req.valid := true;
    host_req.req.src := SRC_HOST;
    host_req.req.op := OP_RDOWN;
    host_req.req.line := l;
    host_req.req.replay := false;
  end;

  ruleset v: Val do
    rule "host stores"
      l = MAIN_LINE & host[l].state = H_E & v != ghost[l]
    ==>
    begin
      host[l].state := H_M;
      host[l].data := v;
      ghost[l] := v;
    end;
  end;

  -- one flush per run keeps the state count down
  rule "probe sends flush"
    l = MAIN_LINE & !probe_req.valid & !probe_sent
  ==>
  begin
    probe_sent := true;
    probe_req.valid := true;
    probe_req.req.src := SRC_PROBE;
    probe_req.req.op := OP_FLUSH;
    probe_req.req.line := l;
    probe_req.req.replay := false;
  end;

  -- The host takes its GO and its GoAck lands in the bank, which frees the line.
  rule "host takes GO, GoAck arrives"
    host[l].go_pending
  ==>
  begin
    check_read(l, host[l].go_data);
    host[l].state := H_E;
    host[l].data := host[l].go_data;
    host[l].go_pending := false;
    host[l].own_pending := false;
    undefine host[l].go_data;
    hold[l] := false;
    wake_all();
  end;

  -- The host answers a back-invalidate at once, with its data when the line is modified.
  rule "snoop response arrives"
    host[l].snooped
  ==>
  var
    dirty: boolean;
    data: Val;
  begin
    dirty := false;
    if host[l].state = H_M then
      dirty := true;
      data := host[l].data;
    end;
    host[l].state := H_I;
    undefine host[l].data;
    host[l].snooped := false;
    sf[l] := false;

    if tracker.valid & tracker.line = l then
      tracker.rsp := true;
      if dirty then
        tracker.data_valid := true;
        tracker.data := data;
      end;
    else
      for m: MshrId do
        if mshr[m].valid & mshr[m].line = l then
          assert mshr[m].wait = WAIT_SNOOP "snoop response without a snoop";
          if mshr[m].op = OP_WRITE then
            way.state := W_M;
            way.data := mshr[m].val;
            ghost[l] := mshr[m].val;
            if mshr[m].merged then
              if mshr[m].merged_op = OP_WRITE then
                way.data := mshr[m].merged_val;
                ghost[l] := mshr[m].merged_val;
              else
                check_read(l, way.data);
              end;
            end;
            free_mshr(m);
          elsif dirty then
            way.state := W_M;
            way.data := data;
            check_read(l, way.data);
            if mshr[m].merged then
              if mshr[m].merged_op = OP_WRITE then
                way.data := mshr[m].merged_val;
                ghost[l] := mshr[m].merged_val;
              else
                check_read(l, way.data);
              end;
            end;
            free_mshr(m);
          elsif wb[l].state != WB_EMPTY then
            -- a clean answer sends the fill to the write-back buffer, which may have taken the line since decide
            fill_line(m, wb[l].data);
          else
            mshr[m].wait := WAIT_MEM;
          end;
        end;
      end;
    end;
    wake_all();
  end;

  -- The tracker ends once the snoop data is in the write-back buffer.
  rule "eviction tracker ends"
    tracker.valid & tracker.line = l & tracker.rsp
    & (!tracker.data_valid | wb[l].state != WB_ISSUED)
  ==>
  begin
    if tracker.data_valid then
      wb[l].state := WB_PENDING;
      wb[l].data := tracker.data;
    end;
    undefine tracker;
    tracker.valid := false;
    wake_all();
  end;

  rule "write-back issues"
    wb[l].state = WB_PENDING
  ==>
  begin
    wb[l].state := WB_ISSUED;
  end;

  rule "write-back B returns"
    wb[l].state = WB_ISSUED
  ==>
  begin
    mem[l] := wb[l].data;
    wb[l].state := WB_EMPTY;
    undefine wb[l].data;
    wake_all();
  end;

end;

-- memory read returns for one MSHR
ruleset m: MshrId do
  rule "fill returns"
    mshr[m].valid & mshr[m].wait = WAIT_MEM
  ==>
  var
    l: Line;
  begin
    l := mshr[m].line;
    assert wb[l].state = WB_EMPTY "fill from memory while the line is in the write-back buffer";
    if mshr[m].op = OP_RDOWN then
      grant_host(l, mem[l]);
      free_mshr(m);
    else
      fill_line(m, mem[l]);
    end;
    wake_all();
  end;
end;

-- properties

invariant "never writable on both sides"
  forall l: Line do
    (host[l].state != H_I | host[l].go_pending) -> !way_holds(l)
  end;

invariant "bank copy is the last write"
  forall l: Line do
    way_holds(l) -> way.data = ghost[l]
  end;

invariant "host copy is the last write"
  forall l: Line do
    host[l].state != H_I -> host[l].data = ghost[l]
  end;

invariant "snoop filter covers the host"
  forall l: Line do
    (host[l].state != H_I | host[l].go_pending) -> sf[l]
  end;

invariant "snoop filter capacity"
  sf_used() <= SF_WAYS;

invariant "port and host entries stay within their share"
  replay_count_shared() <= REPLAY_SHARED;
