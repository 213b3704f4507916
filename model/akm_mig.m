-- One page operation (promotion or demotion) against one lane, its bank's write-back buffer and a reordering memory

const
  LINES: 2;

type
  LineIdx: 0..LINES - 1;
  Val: scalarset(2);

  Tier: enum {DDR, HBM};
  OpKind: enum {PROMOTE, DEMOTE};
  OpState: enum {OP_IDLE, OP_COPY, OP_TABLE, OP_SHOOT, OP_DRAIN, OP_DONE};
  CopyState: enum {C_NONE, C_QUERY, C_READ, C_WRITE, C_DONE};
  AccState: enum {A_NONE, A_ISSUED, A_DONE};
  LaneState: enum {L_NONE, L_XLATE, L_ROUTE, L_PARKED, L_MEM};
  Route: enum {R_HOME, R_DEST, R_BOTH, R_WAIT};
  WbState: enum {WB_NONE, WB_PENDING, WB_SENT};
  FrameState: enum {FR_OTHER, FR_PAGE, FR_FREE, FR_REUSED};
  WalkState: enum {W_NONE, W_ISSUED, W_DONE};
  LookupState: enum {LK_NONE, LK_ASKED, LK_ANSWERED};
  TableWrite: enum {TW_NONE, TW_HELD, TW_ISSUED, TW_DONE};

  -- stale: the location does not hold a value of this page
  MemData: record
    stale: boolean;
    val: Val;
  end;

  Access: record
    state: AccState;
    err: boolean;
    data: MemData;
  end;

  LaneReq: record
    state: LaneState;
    write: boolean;
    val: Val;
    entry_hbm: boolean;
    hit: boolean;
    route: Route;
    woken: boolean;
    colour: boolean;
    acc: array[Tier] of Access;
  end;

  Copy: record
    state: CopyState;
    busy: boolean;
    acc: Access;
  end;

  Walk: record
    state: WalkState;
    stale: boolean;
    in_hbm: boolean;
  end;

  Lookup: record
    state: LookupState;
    stale: boolean;
    in_hbm: boolean;
  end;

var
  -- memory
  mem: array[Tier] of array[LineIdx] of MemData;
  table_in_hbm: boolean;
  reuse: array[LineIdx] of AccState;

  -- bank
  wbb: array[LineIdx] of WbState;
  wbb_val: array[LineIdx] of Val;
  fill: array[LineIdx] of boolean;

  -- lane and remap
  lane: array[LineIdx] of LaneReq;
  tlb_valid: boolean;
  tlb_hbm: boolean;
  lookup: Lookup;
  cache_valid: boolean;
  cache_hbm: boolean;
  walk: Walk;
  table_write: TableWrite;
  table_err: boolean;
  epoch: boolean;

  -- migration engine
  kind: OpKind;
  op: OpState;
  aborted: boolean;
  free_frame: boolean;
  drain_colour: boolean;
  copy: array[LineIdx] of Copy;
  write_bit: array[LineIdx] of boolean;
  frame: FrameState;

  ghost: array[LineIdx] of Val;

-- helpers

function other(t: Tier): Tier;
begin
  if t = DDR then
    return HBM;
  else
    return DDR;
  end;
end;

function source_tier(): Tier;
begin
  if kind = PROMOTE then
    return DDR;
  else
    return HBM;
  end;
end;

function tier_of(in_hbm: boolean): Tier;
begin
  if in_hbm then
    return HBM;
  else
    return DDR;
  end;
end;

function in_table(): boolean;
begin
  return op = OP_COPY | op = OP_TABLE | op = OP_SHOOT;
end;

function copy_in_flight(i: LineIdx): boolean;
begin
  return copy[i].state = C_QUERY | copy[i].state = C_READ | copy[i].state = C_WRITE;
end;

function all_copied(): boolean;
begin
  return forall i: LineIdx do copy[i].state = C_DONE end;
end;

-- A request counts from its lookup cycle, so one still in the route stage holds its colour (counterexample E1).
function epoch_busy(e: boolean): boolean;
begin
  return exists i: LineIdx do
    (lane[i].state = L_ROUTE | lane[i].state = L_MEM) & lane[i].colour = e
  end;
end;

function copies_out(): boolean;
begin
  return exists i: LineIdx do copy[i].state = C_READ | copy[i].state = C_WRITE end;
end;

function write_bits_set(): boolean;
begin
  return exists i: LineIdx do write_bit[i] end;
end;

function write_outstanding(i: LineIdx): boolean;
begin
  return lane[i].state = L_MEM & lane[i].write;
end;

function copy_target(i: LineIdx): Tier;
begin
  if copy[i].state = C_READ then
    return source_tier();
  else
    return other(source_tier());
  end;
end;

-- Is an access to memory line (t, i) in flight (with writes_only, a write)?
-- A copy read left over from an abort is not counted, because its data is dropped (counterexample O1).
function line_has_access(t: Tier; i: LineIdx; writes_only: boolean): boolean;
begin
  return (lane[i].state = L_MEM & lane[i].acc[t].state != A_NONE
          & (!writes_only | lane[i].write))
       | (((copy[i].state = C_READ & in_table()) | copy[i].state = C_WRITE)
          & copy[i].acc.state != A_NONE & copy_target(i) = t
          & (!writes_only | copy[i].state = C_WRITE))
       | (t = HBM & reuse[i] != A_NONE);
end;

procedure check_issue(t: Tier; i: LineIdx; is_write: boolean);
begin
  if line_has_access(t, i, !is_write) then
    error "two accesses to one memory line in flight, one of them a write";
  end;
end;

procedure check_page_frame(t: Tier);
begin
  if t = HBM & frame != FR_PAGE then
    error "page access routed to a frame it does not own";
  end;
end;

procedure clear_access(var a: Access);
begin
  a.state := A_NONE;
  undefine a.err;
  undefine a.data;
end;

procedure issue_access(var a: Access);
begin
  a.state := A_ISSUED;
  undefine a.err;
  undefine a.data;
end;

procedure clear_lane(i: LineIdx);
begin
  lane[i].state := L_NONE;
  undefine lane[i].write;
  undefine lane[i].val;
  undefine lane[i].entry_hbm;
  undefine lane[i].hit;
  undefine lane[i].route;
  undefine lane[i].woken;
  undefine lane[i].colour;
  for t: Tier do
    clear_access(lane[i].acc[t]);
  end;
end;

procedure to_translate(i: LineIdx);
begin
  lane[i].state := L_XLATE;
  undefine lane[i].entry_hbm;
  undefine lane[i].hit;
  undefine lane[i].route;
  undefine lane[i].woken;
  undefine lane[i].colour;
end;

-- A write whose write_wait answer is still on its way when a wake pulses is woken too (counterexample W1).
procedure wake();
begin
  for i: LineIdx do
    if lane[i].state = L_PARKED then
      to_translate(i);
    elsif lane[i].state = L_ROUTE & lane[i].route = R_WAIT then
      lane[i].woken := true;
    end;
  end;
end;

procedure clear_copy(i: LineIdx);
begin
  copy[i].state := C_NONE;
  undefine copy[i].busy;
  clear_access(copy[i].acc);
end;

procedure remove_from_table();
begin
  op := OP_DRAIN;
  for i: LineIdx do
    if copy[i].state = C_QUERY then
      clear_copy(i);
    end;
  end;
  wake();
  if free_frame then
    drain_colour := epoch;
    epoch := !epoch;
  end;
end;

procedure abort();
begin
  aborted := true;
  free_frame := kind = PROMOTE;
  remove_from_table();
end;

procedure shootdown();
begin
  tlb_valid := false;
  undefine tlb_hbm;
  cache_valid := false;
  undefine cache_hbm;
  if lookup.state != LK_NONE then
    lookup.stale := true;
  end;
  if walk.state != W_NONE then
    walk.stale := true;
  end;
end;

-- start

ruleset k: OpKind; loaded: boolean; cached: boolean; v: Val do
  startstate "reset"
  begin
    kind := k;
    table_in_hbm := k = DEMOTE;
    for i: LineIdx do
      mem[DDR][i].stale := k = DEMOTE;
      mem[HBM][i].stale := k = PROMOTE;
      if k = PROMOTE then
        mem[DDR][i].val := v;
        undefine mem[HBM][i].val;
      else
        mem[HBM][i].val := v;
        undefine mem[DDR][i].val;
      end;
      reuse[i] := A_NONE;
      wbb[i] := WB_NONE;
      undefine wbb_val[i];
      fill[i] := false;
      clear_lane(i);
      clear_copy(i);
      write_bit[i] := false;
      ghost[i] := v;
    end;
    tlb_valid := loaded;
    if loaded then
      tlb_hbm := k = DEMOTE;
    else
      undefine tlb_hbm;
    end;
    cache_valid := cached;
    if cached then
      cache_hbm := k = DEMOTE;
    else
      undefine cache_hbm;
    end;
    lookup.state := LK_NONE;
    undefine lookup.stale;
    undefine lookup.in_hbm;
    walk.state := W_NONE;
    undefine walk.stale;
    undefine walk.in_hbm;
    table_write := TW_NONE;
    undefine table_err;
    epoch := false;
    op := OP_IDLE;
    aborted := false;
    free_frame := false;
    undefine drain_colour;
    if k = DEMOTE then
      frame := FR_PAGE;
    else
      frame := FR_OTHER;
    end;
  end;
end;

-- bank

ruleset i: LineIdx; v: Val do
  rule "bank write into the write-back buffer"
    (wbb[i] = WB_NONE & !fill[i]) | wbb[i] = WB_PENDING
  ==>
  begin
    wbb[i] := WB_PENDING;
    wbb_val[i] := v;
  end;
end;

ruleset i: LineIdx do
  rule "bank sends a write-back to the lane"
    wbb[i] = WB_PENDING & lane[i].state = L_NONE
  ==>
  begin
    wbb[i] := WB_SENT;
    lane[i].state := L_XLATE;
    lane[i].write := true;
    lane[i].val := wbb_val[i];
  end;

  rule "bank sends a fill to the lane"
    wbb[i] = WB_NONE & !fill[i] & lane[i].state = L_NONE
  ==>
  begin
    fill[i] := true;
    lane[i].state := L_XLATE;
    lane[i].write := false;
  end;
end;

-- lane

ruleset i: LineIdx do
  rule "lane lookup as the request moves to the route stage"
    lane[i].state = L_XLATE & tlb_valid
  ==>
  var
    r: Route;
  begin
    lane[i].entry_hbm := tlb_hbm;
    lane[i].colour := epoch;
    lane[i].woken := false;
    lane[i].hit := in_table();
    r := R_HOME;
    if in_table() then
      if !lane[i].write then
        if copy[i].state = C_DONE then
          r := R_DEST;
        end;
      elsif all_copied() | copy_in_flight(i) then
        r := R_WAIT;
      elsif copy[i].state = C_DONE then
        r := R_BOTH;
      end;
      if lane[i].write & r != R_WAIT then
        if write_bit[i] then
          error "second lane write of one line in flight";
        end;
        write_bit[i] := true;
      end;
    end;
    lane[i].route := r;
    lane[i].state := L_ROUTE;
  end;

  rule "lane route stage"
    lane[i].state = L_ROUTE
  ==>
  var
    home: Tier;
    dest: Tier;
  begin
    home := tier_of(lane[i].entry_hbm);
    dest := other(source_tier());
    switch lane[i].route
    case R_WAIT:
      if lane[i].woken then
        to_translate(i);
      else
        lane[i].state := L_PARKED;
        undefine lane[i].entry_hbm;
        undefine lane[i].hit;
        undefine lane[i].route;
        undefine lane[i].woken;
        undefine lane[i].colour;
      end;
    case R_HOME:
      check_issue(home, i, lane[i].write);
      check_page_frame(home);
      issue_access(lane[i].acc[home]);
      lane[i].state := L_MEM;
    case R_DEST:
      check_issue(dest, i, false);
      check_page_frame(dest);
      issue_access(lane[i].acc[dest]);
      lane[i].state := L_MEM;
    case R_BOTH:
      if home = dest then
        error "write_both with the home equal to the destination";
      end;
      check_issue(home, i, true);
      check_issue(dest, i, true);
      check_page_frame(home);
      check_page_frame(dest);
      issue_access(lane[i].acc[home]);
      issue_access(lane[i].acc[dest]);
      lane[i].state := L_MEM;
    end;
  end;

  rule "lane answers the bank"
    lane[i].state = L_MEM
    & forall t: Tier do lane[i].acc[t].state != A_ISSUED end
  ==>
  begin
    if lane[i].write then
      if wbb[i] != WB_SENT then
        error "write answer without a write-back in flight";
      end;
      ghost[i] := lane[i].val;
      wbb[i] := WB_NONE;
      undefine wbb_val[i];
      if lane[i].hit then
        if !write_bit[i] then
          error "wdone for a line without a write in flight";
        end;
        write_bit[i] := false;
      end;
    else
      if !fill[i] then
        error "fill answer without a fill in flight";
      end;
      for t: Tier do
        if lane[i].acc[t].state = A_DONE then
          if lane[i].acc[t].data.stale then
            error "read returned data that is not the page's";
          elsif lane[i].acc[t].data.val != ghost[i] then
            error "read returned stale data";
          end;
        end;
      end;
      fill[i] := false;
    end;
    clear_lane(i);
  end;
end;

rule "translation buffer drops the page"
  tlb_valid
==>
begin
  tlb_valid := false;
  undefine tlb_hbm;
end;

rule "lane sends a lookup to the remap unit"
  !tlb_valid & lookup.state = LK_NONE
  & exists i: LineIdx do lane[i].state = L_XLATE end
==>
begin
  lookup.state := LK_ASKED;
  lookup.stale := false;
end;

rule "lane takes the lookup answer"
  lookup.state = LK_ANSWERED
==>
begin
  if !lookup.stale then
    tlb_valid := true;
    tlb_hbm := lookup.in_hbm;
  end;
  lookup.state := LK_NONE;
  undefine lookup.stale;
  undefine lookup.in_hbm;
end;

-- remap cache, walk and table write

rule "remap cache drops the page"
  cache_valid
==>
begin
  cache_valid := false;
  undefine cache_hbm;
end;

rule "remap cache answers a lookup"
  lookup.state = LK_ASKED & cache_valid
==>
begin
  lookup.state := LK_ANSWERED;
  lookup.in_hbm := cache_hbm;
end;

rule "walk issues"
  lookup.state = LK_ASKED & !cache_valid & walk.state = W_NONE
  & table_write = TW_NONE
==>
begin
  walk.state := W_ISSUED;
  walk.stale := false;
end;

rule "walk read performed"
  walk.state = W_ISSUED
==>
begin
  if table_write = TW_ISSUED | table_write = TW_DONE then
    error "walk and table write of one table line in flight";
  end;
  walk.state := W_DONE;
  walk.in_hbm := table_in_hbm;
end;

rule "walk answers"
  walk.state = W_DONE
==>
begin
  if walk.stale then
    walk.state := W_ISSUED;
    walk.stale := false;
    undefine walk.in_hbm;
  else
    cache_valid := true;
    cache_hbm := walk.in_hbm;
    if lookup.state = LK_ASKED then
      lookup.state := LK_ANSWERED;
      lookup.in_hbm := walk.in_hbm;
    end;
    walk.state := W_NONE;
    undefine walk.stale;
    undefine walk.in_hbm;
  end;
end;

rule "table write issues"
  table_write = TW_HELD & walk.state = W_NONE
==>
begin
  table_write := TW_ISSUED;
end;

ruleset err: boolean do
  rule "table write performed"
    table_write = TW_ISSUED
  ==>
  begin
    table_err := err;
    if !err then
      table_in_hbm := kind = PROMOTE;
    end;
    table_write := TW_DONE;
  end;
end;

-- A failed table write changed nothing, so the abort needs no shootdown.
rule "table write done"
  table_write = TW_DONE
==>
begin
  table_write := TW_NONE;
  if table_err then
    abort();
  else
    op := OP_SHOOT;
  end;
  undefine table_err;
end;

rule "commit shoots the page down"
  op = OP_SHOOT
==>
var
  home: Tier;
begin
  home := tier_of(table_in_hbm);
  for i: LineIdx do
    if mem[home][i].stale then
      error "commit with a line missing from the new home";
    elsif mem[home][i].val != ghost[i] then
      error "commit with a line's last write missing from the new home";
    end;
  end;
  shootdown();
  free_frame := kind = DEMOTE;
  remove_from_table();
end;

-- memory

ruleset i: LineIdx; t: Tier do
  rule "memory performs a lane access"
    lane[i].state = L_MEM & lane[i].acc[t].state = A_ISSUED
  ==>
  begin
    if t = HBM & frame != FR_PAGE then
      error "page access reached a frame it does not own";
    end;
    lane[i].acc[t].state := A_DONE;
    lane[i].acc[t].err := false;
    if lane[i].write then
      mem[t][i].stale := false;
      mem[t][i].val := lane[i].val;
    else
      lane[i].acc[t].data := mem[t][i];
    end;
  end;
end;

ruleset i: LineIdx; err: boolean do
  rule "memory performs a copy access"
    (copy[i].state = C_READ | copy[i].state = C_WRITE)
    & copy[i].acc.state = A_ISSUED
  ==>
  var
    t: Tier;
  begin
    t := copy_target(i);
    if t = HBM & frame != FR_PAGE then
      error "copy reached a frame the page does not own";
    end;
    copy[i].acc.state := A_DONE;
    copy[i].acc.err := err;
    if copy[i].state = C_READ then
      copy[i].acc.data := mem[t][i];
    else
      mem[t][i] := copy[i].acc.data;
    end;
  end;
end;

ruleset i: LineIdx do
  rule "memory performs another page's write to the freed frame"
    reuse[i] = A_ISSUED
  ==>
  begin
    reuse[i] := A_NONE;
    mem[HBM][i].stale := true;
    undefine mem[HBM][i].val;
  end;
end;

-- migration engine

rule "operation starts"
  op = OP_IDLE
==>
begin
  op := OP_COPY;
  if kind = PROMOTE then
    frame := FR_PAGE;
  end;
end;

ruleset i: LineIdx do
  rule "copy queries the write-back buffer"
    op = OP_COPY & copy[i].state = C_NONE
  ==>
  begin
    copy[i].state := C_QUERY;
    copy[i].busy := wbb[i] != WB_NONE;
  end;

  rule "copy takes the query answer"
    op = OP_COPY & copy[i].state = C_QUERY
  ==>
  begin
    if copy[i].busy then
      clear_copy(i);
      wake();
    else
      check_issue(source_tier(), i, false);
      copy[i].state := C_READ;
      undefine copy[i].busy;
      issue_access(copy[i].acc);
    end;
  end;

  rule "copy read answers"
    copy[i].state = C_READ & copy[i].acc.state = A_DONE
  ==>
  var
    data: MemData;
  begin
    if op != OP_COPY then
      clear_copy(i);
    elsif copy[i].acc.err then
      clear_copy(i);
      abort();
    else
      data := copy[i].acc.data;
      check_issue(other(source_tier()), i, true);
      check_page_frame(other(source_tier()));
      copy[i].state := C_WRITE;
      issue_access(copy[i].acc);
      copy[i].acc.data := data;
    end;
  end;

  rule "copy write answers"
    copy[i].state = C_WRITE & copy[i].acc.state = A_DONE
  ==>
  begin
    if op != OP_COPY then
      clear_copy(i);
    elsif copy[i].acc.err then
      clear_copy(i);
      abort();
    else
      copy[i].state := C_DONE;
      undefine copy[i].busy;
      clear_access(copy[i].acc);
      wake();
    end;
  end;
end;

rule "commit writes the remap entry"
  op = OP_COPY & all_copied() & !write_bits_set()
==>
begin
  op := OP_TABLE;
  table_write := TW_HELD;
end;

-- A freed frame also waits for the engine's own copies (counterexample F1). The slot is kept until its write bits
-- are clear, so that a late wdone never reaches the next operation in it.
rule "operation retires"
  op = OP_DRAIN & !copies_out() & !write_bits_set()
  & (!free_frame | !epoch_busy(drain_colour))
==>
begin
  op := OP_DONE;
  if free_frame then
    frame := FR_FREE;
  end;
  undefine drain_colour;
end;

ruleset i: LineIdx do
  rule "another page writes the freed frame"
    (frame = FR_FREE | frame = FR_REUSED) & reuse[i] = A_NONE
  ==>
  begin
    check_issue(HBM, i, true);
    frame := FR_REUSED;
    reuse[i] := A_ISSUED;
  end;
end;

-- properties

invariant "the source holds every line's last write while the page is in flight"
  in_table() ->
  forall i: LineIdx do
    !write_outstanding(i)
    -> (!mem[source_tier()][i].stale & mem[source_tier()][i].val = ghost[i])
  end;

invariant "a copied line's destination holds its last write"
  in_table() ->
  forall i: LineIdx do
    (copy[i].state = C_DONE & !write_outstanding(i))
    -> (!mem[other(source_tier())][i].stale
        & mem[other(source_tier())][i].val = ghost[i])
  end;

invariant "the page's home holds every line's last write"
  !in_table() ->
  forall i: LineIdx do
    !write_outstanding(i)
    -> (!mem[tier_of(table_in_hbm)][i].stale
        & mem[tier_of(table_in_hbm)][i].val = ghost[i])
  end;

invariant "the remap entry names a frame only while the page owns it"
  table_in_hbm -> frame = FR_PAGE;

invariant "a translation names a frame only while the page owns it"
  ((tlb_valid & tlb_hbm) | (cache_valid & cache_hbm)) -> frame = FR_PAGE;

invariant "the outcome matches the remap entry"
  op = OP_DONE -> (table_in_hbm = ((kind = PROMOTE) != aborted));

liveness "every write completes and the operation ends"
  op = OP_DONE
  & forall i: LineIdx do
      lane[i].state = L_NONE & wbb[i] = WB_NONE
    end;
