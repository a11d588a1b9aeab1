-- Message-level model of one slice: lock table, line states, write slots and FLUSH.

const
  HOSTS: 2;
  LINES: 2;           -- all lines map to one cache set
  WAYS: 1;
  LOCKS: 2;
  SLOTS: 2;           -- write slots
  RESERVE: 1;         -- slots request writes may not take
  REQS: 2;            -- requests host 0 sends in a run
  REQS1: 1;           -- requests host 1 sends in a run
  PIPE: 2;            -- data-pipeline slots in flight
  ERRORS: 2;          -- SLVERR responses memory may give in a run
  VARIANT: 0;         -- 0 is the specified design, others remove one rule

  -- Variants (make variants expects each to fail):
  --   1  lock entry freed at completion, not at the final slot
  --   2  FLUSH walk skips Folding lines
  --   3  FLUSH walk ignores Evicting lines
  --   4  AW held by any busy slot to its line, not only older ones
  --   5  AR not held by busy write slots to its line
  --   6  partial-strobe write replaces the stored poison bit
  --   7  write data in one FIFO, AWs in slot order
  --   8  write data in one FIFO, AWs in FIFO order
  --   9  READ return with SLVERR takes its write slot at once
  --  10  no containment after a second writeback SLVERR
  --  11  request WRITE with SLVERR completes and releases its line

  NREQ: REQS + REQS1;

type
  Host: 0..HOSTS-1;
  Line: 0..LINES-1;
  WayIndex: 0..WAYS-1;
  WayOption: 0..WAYS;  -- WAYS means not cached
  LockId: 0..LOCKS-1;
  LockOption: 0..LOCKS;
  Slot: 0..SLOTS-1;
  SlotOption: 0..SLOTS;
  Rid: 0..NREQ-1;
  RidCount: 0..NREQ;
  Version: 0..NREQ;
  Count: 0..REQS;
  Epoch: 0..1;
  PipeIndex: 0..PIPE-1;
  PipeCount: 0..PIPE;
  ErrorCount: 0..ERRORS;

  Op: enum { OP_READ, OP_WRITE, OP_WRITEP, OP_FETCH, OP_POSTED, OP_FLUSH };

  ReqState: enum {
    RQ_IDLE, RQ_INTAKE, RQ_WAITER, RQ_READY, RQ_BLOCKED, RQ_NEEDWAY, RQ_EVWAIT,
    RQ_NEEDAR, RQ_INAR, RQ_WRITING, RQ_INPIPE, RQ_FLDRAIN, RQ_FLWALK, RQ_FLWAIT,
    RQ_DONE };

  WayState: enum { W_INVALID, W_FILLING, W_CLEAN, W_DIRTY, W_ACCUM, W_FOLDING,
                   W_EVICTING };

  SlotKind: enum { K_OP, K_FOLD, K_EVWB, K_WALKWB, K_FILL, K_RDRET, K_WRMISS,
                   K_PWB };

  WriteClass: enum { C_WB, C_REQ };
  WritePhase: enum { WS_RESV, WS_DATA, WS_AW };

  Request: record
    st: ReqState;
    op: Op;
    line: Line;
    gseq: RidCount;       -- grant order on its line
    epoch: Epoch;         -- posted reduction or FLUSH barrier epoch
    wmiss: boolean;       -- ready-FIFO entry is a write miss
    pwr: boolean;         -- ready-FIFO entry is a poison write
    resp: boolean;        -- response delivered
    lock: LockId;
  end;

  LockEntry: record
    valid: boolean;
    closing: boolean;     -- only used by variant 1
    line: Line;
    owner: Rid;
    waiters: array [Rid] of Rid;
    count: RidCount;
  end;

  CacheWay: record
    st: WayState;
    tag: Line;
    ver: Version;
    poison: boolean;
    wide: boolean;        -- data held in accumulator format
    after: WayState;      -- state a Folding entry takes when its fold is written
    claim: Rid;           -- miss that gets the way after eviction
    blocked: Rid;         -- owner blocked on the eviction
    flushwait: array [Host] of boolean;
  end;

  WriteSlot: record
    busy: boolean;
    phase: WritePhase;
    class: WriteClass;
    line: Line;
    age: Slot;            -- 0 is the oldest busy slot
    rid: Rid;             -- request write or poison write
    ver: Version;
    poison: boolean;      -- WUSER
    partial: boolean;
    expect: Version;      -- memory version a partial write merges onto
    retried: boolean;
    walk: boolean;        -- FLUSH writeback of a line that stays cached
    ahead: PipeCount;     -- slots issued before the AW that finish before B
  end;

  PipeSlot: record
    kind: SlotKind;
    rid: Rid;
    way: WayIndex;
    line: Line;
    slot: Slot;
    ver: Version;         -- memory data for a return slot
    poison: boolean;
    fold: boolean;
    failed: boolean;
  end;

  LineData: record
    ver: Version;
    poison: boolean;
  end;

  FlushUnit: record
    epoch: Epoch;
    pending: array [Epoch] of Count;
    need: array [Epoch] of array [Line] of Version;
    walk: WayOption;
    mask: array [Slot] of boolean;
    failed: boolean;
  end;

var
  req: array [Rid] of Request;
  issued: array [Host] of Count;
  intake: RidCount;                 -- NREQ means empty
  lock: array [LockId] of LockEntry;
  way: array [WayIndex] of CacheWay;
  ready: array [Rid] of Rid;
  readyCount: RidCount;
  hold: boolean;
  holder: Rid;
  wslot: array [Slot] of WriteSlot;
  wfifo: array [0..2*SLOTS-1] of Slot;
  wfifoCount: 0..2*SLOTS;
  pipe: array [PipeIndex] of PipeSlot;
  pipeCount: PipeCount;
  mem: array [Line] of LineData;
  ref: array [Line] of LineData;
  granted: array [Line] of RidCount;
  executed: array [Line] of RidCount;
  flush: array [Host] of FlushUnit;
  errors: ErrorCount;
  contain: boolean;
  poisonPending: array [Line] of boolean;
  poisonAhead: array [Line] of PipeCount;

-- HELPERS

function HostOf(r: Rid): Host;
begin
  if r < REQS then
    return 0;
  end;
  return 1;
end;

function Limit(h: Host): Count;
begin
  if h = 0 then
    return REQS;
  end;
  return REQS1;
end;

function FindWay(l: Line): WayOption;
begin
  for w: WayIndex do
    if way[w].st != W_INVALID & way[w].tag = l then
      return w;
    end;
  end;
  return WAYS;
end;

function FindLock(l: Line): LockOption;
begin
  for k: LockId do
    if lock[k].valid & lock[k].line = l then
      return k;
    end;
  end;
  return LOCKS;
end;

function FreeLock(): LockOption;
begin
  for k: LockId do
    if !lock[k].valid then
      return k;
    end;
  end;
  return LOCKS;
end;

function Pinned(w: WayIndex): boolean;
begin
  return way[w].st != W_INVALID & FindLock(way[w].tag) != LOCKS;
end;

function BusySlots(): SlotOption;
var n: SlotOption;
begin
  n := 0;
  for s: Slot do
    if wslot[s].busy then n := n + 1; end;
  end;
  return n;
end;

function RequestSlots(): SlotOption;
var n: SlotOption;
begin
  n := 0;
  for s: Slot do
    if wslot[s].busy & wslot[s].class = C_REQ then n := n + 1; end;
  end;
  return n;
end;

-- WRITE misses and poison writes hold their line's lock and are C_REQ.
-- Evictions and walk writebacks hold no lock and may take the reserved slots.
function FreeSlot(class: WriteClass): SlotOption;
begin
  if class = C_REQ & SLOTS - BusySlots() <= RESERVE then
    return SLOTS;
  end;
  for s: Slot do
    if !wslot[s].busy then
      return s;
    end;
  end;
  return SLOTS;
end;

function WriteBusy(l: Line): boolean;
begin
  return exists s: Slot do wslot[s].busy & wslot[s].line = l end;
end;

function WaySlotInPipe(w: WayIndex): boolean;
begin
  return exists i: PipeIndex do
    i < pipeCount & pipe[i].way = w
    & (pipe[i].kind = K_EVWB | pipe[i].kind = K_WALKWB | pipe[i].kind = K_OP
       | pipe[i].kind = K_FOLD)
  end;
end;

function Owner(r: Rid): boolean;
begin
  return req[r].st = RQ_READY | req[r].st = RQ_BLOCKED | req[r].st = RQ_NEEDWAY
       | req[r].st = RQ_EVWAIT | req[r].st = RQ_NEEDAR | req[r].st = RQ_INAR
       | req[r].st = RQ_WRITING;
end;

function Quiet(): boolean;
begin
  return (forall h: Host do issued[h] = Limit(h) end)
       & (forall r: Rid do req[r].st = RQ_DONE end)
       & pipeCount = 0
       & (forall s: Slot do !wslot[s].busy end);
end;

-- SEQUENTIAL REFERENCE

procedure CheckOrder(r: Rid);
begin
  alias q: req[r] do
    assert q.gseq = executed[q.line] "operation out of lock-grant order";
    for o: Rid do
      if HostOf(o) = HostOf(r) & o < r & req[o].op != OP_FLUSH
         & req[o].line = q.line then
        assert req[o].gseq < q.gseq "operations of one host out of issue order";
      end;
    end;
    executed[q.line] := executed[q.line] + 1;
  end;
end;

procedure CheckData(l: Line; v: Version; p: boolean);
begin
  if p then
    assert ref[l].poison | contain "poison the sequential model does not have";
  else
    assert !ref[l].poison "poisoned line returned as good data";
    assert v = ref[l].ver "value differs from the sequential model";
  end;
end;

procedure Respond(r: Rid);
begin
  assert !req[r].resp "request answered twice";
  req[r].resp := true;
end;

-- READY FIFO AND OWNERSHIP

procedure PushReady(r: Rid);
begin
  ready[readyCount] := r;
  readyCount := readyCount + 1;
end;

procedure PopReady();
begin
  for i: Rid do
    if i + 1 < readyCount then
      ready[i] := ready[i + 1];
    end;
  end;
  readyCount := readyCount - 1;
  undefine ready[readyCount];
end;

procedure StartOwner(r: Rid);
var w: WayOption;
begin
  alias q: req[r] do
    w := FindWay(q.line);
    if w = WAYS then
      switch q.op
      case OP_READ:
        q.st := RQ_NEEDAR;
      case OP_WRITE, OP_WRITEP:
        q.st := RQ_READY;
        q.wmiss := true;
        PushReady(r);
      else
        q.st := RQ_NEEDWAY;
      end;
    else
      switch way[w].st
      case W_EVICTING:
        assert isundefined(way[w].blocked) "second owner blocked on one eviction";
        q.st := RQ_BLOCKED;
        way[w].blocked := r;
      case W_FILLING:
        error "new owner found its line Filling";
      else
        q.st := RQ_READY;
        PushReady(r);
      end;
    end;
  end;
end;

procedure FreeLockEntry(k: LockId);
begin
  undefine lock[k];
  lock[k].valid := false;
  lock[k].closing := false;
  lock[k].count := 0;
end;

-- Ownership passes at the final slot, or the entry is freed.
procedure Release(r: Rid);
var k: LockId;
    n: Rid;
begin
  k := req[r].lock;
  assert lock[k].valid & lock[k].owner = r "release by a request that is not owner";
  undefine req[r].lock;
  if lock[k].count > 0 then
    n := lock[k].waiters[0];
    for i: Rid do
      if i + 1 < lock[k].count then
        lock[k].waiters[i] := lock[k].waiters[i + 1];
      end;
    end;
    lock[k].count := lock[k].count - 1;
    undefine lock[k].waiters[lock[k].count];
    lock[k].owner := n;
    StartOwner(n);
  elsif VARIANT = 1 then
    lock[k].closing := true;
  else
    FreeLockEntry(k);
  end;
end;

-- Variant 1 frees an ownerless entry only when its last owner completes.
procedure Completed(r: Rid);
begin
  if VARIANT = 1 then
    for k: LockId do
      if lock[k].valid & lock[k].closing & lock[k].owner = r then
        FreeLockEntry(k);
      end;
    end;
  end;
end;

procedure Finish(r: Rid);
begin
  req[r].st := RQ_DONE;
  undefine req[r].epoch;
  req[r].wmiss := false;
  req[r].pwr := false;
  Completed(r);
end;

-- WRITE SLOTS

procedure Reserve(s: Slot; class: WriteClass; l: Line);
begin
  wslot[s].busy := true;
  wslot[s].phase := WS_RESV;
  wslot[s].class := class;
  wslot[s].line := l;
  wslot[s].age := BusySlots() - 1;
  wslot[s].retried := false;
  wslot[s].partial := false;
  wslot[s].walk := false;
end;

procedure DataReady(s: Slot);
begin
  wslot[s].phase := WS_DATA;
  if VARIANT = 7 | VARIANT = 8 then
    wfifo[wfifoCount] := s;
    wfifoCount := wfifoCount + 1;
  end;
end;

procedure FreeWriteSlot(s: Slot);
begin
  for o: Slot do
    if wslot[o].busy & wslot[o].age > wslot[s].age then
      wslot[o].age := wslot[o].age - 1;
    end;
  end;
  undefine wslot[s];
  wslot[s].busy := false;
  for h: Host do
    flush[h].mask[s] := false;
  end;
end;

function AwHeld(s: Slot): boolean;
begin
  return exists o: Slot do
    o != s & wslot[o].busy & wslot[o].line = wslot[s].line
    & (wslot[o].age < wslot[s].age | VARIANT = 4)
  end;
end;

-- DATA PIPELINE

procedure Issue(kind: SlotKind; r: Rid; w: WayIndex; l: Line);
begin
  assert pipeCount < PIPE "pipeline overflow";
  undefine pipe[pipeCount];
  pipe[pipeCount].kind := kind;
  pipe[pipeCount].rid := r;
  pipe[pipeCount].way := w;
  pipe[pipeCount].line := l;
  pipe[pipeCount].fold := false;
  pipe[pipeCount].failed := false;
  pipeCount := pipeCount + 1;
end;

-- State change made at D0 by an operation slot on a cached line.
procedure OpState(w: WayIndex; o: Op);
var next: WayState;
begin
  switch o
  case OP_READ:
    return;
  case OP_POSTED:
    next := W_ACCUM;
  else
    next := W_DIRTY;
  end;
  if way[w].st = W_FOLDING then
    way[w].after := next;
  elsif way[w].st = W_CLEAN | way[w].st = W_DIRTY | way[w].st = W_ACCUM then
    if !(way[w].st = W_ACCUM & next = W_DIRTY) then
      way[w].st := next;
    else
      error "plain operation issued on an Accumulating line without a fold";
    end;
  else
    error "operation issued on a line in a transient state";
  end;
end;

-- An operation takes effect on the line data at D7.
procedure Execute(r: Rid; w: WayIndex);
var h: Host;
    l: Line;
begin
  h := HostOf(r);
  l := req[r].line;
  CheckOrder(r);
  if req[r].op != OP_POSTED then
    assert !way[w].wide "plain access to unfolded accumulator data";
  end;
  if req[r].op != OP_WRITE then
    CheckData(l, way[w].ver, way[w].poison);
  end;
  switch req[r].op
  case OP_READ:
  case OP_FETCH, OP_POSTED:
    if !way[w].poison then
      ref[l].ver := ref[l].ver + 1;
      way[w].ver := ref[l].ver;
      if req[r].op = OP_POSTED then
        way[w].wide := true;
        if flush[h].need[req[r].epoch][l] < ref[l].ver then
          flush[h].need[req[r].epoch][l] := ref[l].ver;
        end;
      end;
    end;
  case OP_WRITE:
    ref[l].ver := ref[l].ver + 1;
    ref[l].poison := false;
    way[w].ver := ref[l].ver;
    way[w].poison := false;
  case OP_WRITEP:
    ref[l].ver := ref[l].ver + 1;
    way[w].ver := ref[l].ver;
  end;
  Respond(r);
end;

-- The reference poisons a line behind the slots already in flight.
procedure PoisonAfterPipe(l: Line);
begin
  if pipeCount = 0 then
    ref[l].poison := true;
  else
    poisonPending[l] := true;
    poisonAhead[l] := pipeCount;
  end;
end;

procedure Complete();
var p: PipeSlot;
    w: WayIndex;
    s: Slot;
    r: Rid;
    l: Line;
begin
  p := pipe[0];
  for i: PipeIndex do
    if i + 1 < pipeCount then
      pipe[i] := pipe[i + 1];
    end;
  end;
  pipeCount := pipeCount - 1;
  undefine pipe[pipeCount];
  for o: Slot do
    if wslot[o].busy & wslot[o].phase = WS_AW & wslot[o].ahead > 0 then
      wslot[o].ahead := wslot[o].ahead - 1;
    end;
  end;
  w := p.way;
  switch p.kind
  case K_OP:
    Execute(p.rid, w);
    if req[p.rid].st = RQ_INPIPE then
      Finish(p.rid);
    end;

  case K_FOLD:
    assert way[w].st = W_FOLDING "fold written to a line that is not Folding";
    way[w].wide := false;
    way[w].st := way[w].after;
    undefine way[w].after;

  case K_EVWB, K_WALKWB:
    if p.kind = K_EVWB then
      way[w].wide := false;
    elsif p.fold then
      way[w].wide := false;
      if p.kind = K_WALKWB then
        way[w].st := way[w].after;
        undefine way[w].after;
      end;
    end;
    assert !way[w].wide "writeback of unfolded accumulator data";
    s := p.slot;
    wslot[s].ver := way[w].ver;
    wslot[s].poison := way[w].poison;
    DataReady(s);

  case K_FILL:
    if p.failed then
      ref[p.line].poison := true;
    end;
    way[w].ver := p.ver;
    way[w].poison := p.poison;
    way[w].wide := false;
    Execute(p.rid, w);
    if req[p.rid].st = RQ_INPIPE then
      Finish(p.rid);
    end;

  case K_RDRET:
    r := p.rid;
    CheckOrder(r);
    if p.failed then
      ref[p.line].poison := true;
    end;
    CheckData(p.line, p.ver, p.poison);
    Respond(r);
    if VARIANT = 9 & req[r].st = RQ_WRITING then
      DataReady(p.slot);
    end;
    if req[r].st = RQ_INPIPE then
      Finish(r);
    end;

  case K_WRMISS:
    r := p.rid;
    l := p.line;
    s := p.slot;
    CheckOrder(r);
    wslot[s].expect := ref[l].ver;
    ref[l].ver := ref[l].ver + 1;
    if req[r].op = OP_WRITE then
      ref[l].poison := false;
    end;
    wslot[s].ver := ref[l].ver;
    wslot[s].poison := false;
    wslot[s].partial := req[r].op = OP_WRITEP;
    DataReady(s);

  case K_PWB:
    s := p.slot;
    wslot[s].ver := ref[p.line].ver;
    wslot[s].poison := true;
    DataReady(s);
  end;

  for n: Line do
    if poisonPending[n] then
      poisonAhead[n] := poisonAhead[n] - 1;
      if poisonAhead[n] = 0 then
        ref[n].poison := true;
        poisonPending[n] := false;
        undefine poisonAhead[n];
      end;
    end;
  end;
end;

-- STARTSTATE

startstate
begin
  undefine req;
  for r: Rid do
    req[r].st := RQ_IDLE;
    req[r].wmiss := false;
    req[r].pwr := false;
    req[r].resp := false;
  end;
  for h: Host do
    issued[h] := 0;
    undefine flush[h];
    flush[h].epoch := 0;
    for e: Epoch do
      flush[h].pending[e] := 0;
      for l: Line do
        flush[h].need[e][l] := 0;
      end;
    end;
    for s: Slot do
      flush[h].mask[s] := false;
    end;
    flush[h].failed := false;
  end;
  intake := NREQ;
  for k: LockId do
    FreeLockEntry(k);
  end;
  undefine way;
  for w: WayIndex do
    way[w].st := W_INVALID;
    for h: Host do
      way[w].flushwait[h] := false;
    end;
  end;
  undefine ready;
  readyCount := 0;
  hold := false;
  undefine holder;
  undefine wslot;
  for s: Slot do
    wslot[s].busy := false;
  end;
  undefine wfifo;
  wfifoCount := 0;
  undefine pipe;
  pipeCount := 0;
  for l: Line do
    mem[l].ver := 0;
    mem[l].poison := false;
    ref[l].ver := 0;
    ref[l].poison := false;
    granted[l] := 0;
    executed[l] := 0;
    poisonPending[l] := false;
    undefine poisonAhead[l];
  end;
  errors := 0;
  contain := false;
end;

-- HOSTS AND INTAKE

ruleset h: Host; o: Op; l: Line do
  rule "host sends a request"
    issued[h] < Limit(h) & intake = NREQ
    & (o != OP_FLUSH | l = 0)
    & !(o = OP_FLUSH & exists x: Rid do
          HostOf(x) = h & req[x].st != RQ_IDLE & req[x].st != RQ_DONE
          & req[x].op = OP_FLUSH end)
  ==>
  var r: Rid;
  begin
    r := h * REQS + issued[h];
    issued[h] := issued[h] + 1;
    req[r].st := RQ_INTAKE;
    req[r].op := o;
    if o != OP_FLUSH then
      req[r].line := l;
    end;
    intake := r;
  end;
end;

rule "intake takes a FLUSH"
  intake != NREQ & req[intake].op = OP_FLUSH
==>
var h: Host;
begin
  h := HostOf(intake);
  req[intake].epoch := flush[h].epoch;
  flush[h].epoch := 1 - flush[h].epoch;
  req[intake].st := RQ_FLDRAIN;
  intake := NREQ;
end;

rule "intake takes a line request"
  intake != NREQ & req[intake].op != OP_FLUSH & !hold
  & (FindLock(req[intake].line) != LOCKS | FreeLock() != LOCKS)
==>
var r: Rid;
    k: LockOption;
    h: Host;
begin
  r := intake;
  intake := NREQ;
  h := HostOf(r);
  alias q: req[r] do
    q.gseq := granted[q.line];
    granted[q.line] := granted[q.line] + 1;
    if q.op = OP_POSTED then
      q.epoch := flush[h].epoch;
      flush[h].pending[q.epoch] := flush[h].pending[q.epoch] + 1;
    end;
    k := FindLock(q.line);
    if k != LOCKS then
      lock[k].waiters[lock[k].count] := r;
      lock[k].count := lock[k].count + 1;
      q.lock := k;
      q.st := RQ_WAITER;
    else
      k := FreeLock();
      lock[k].valid := true;
      lock[k].closing := false;
      lock[k].line := q.line;
      lock[k].owner := r;
      q.lock := k;
      StartOwner(r);
    end;
  end;
end;

-- VICTIM CHOICE AND SET HOLD

ruleset r: Rid; w: WayIndex do
  rule "miss takes a way"
    req[r].st = RQ_NEEDWAY & !Pinned(w)
    & (way[w].st = W_INVALID | way[w].st = W_CLEAN | way[w].st = W_DIRTY
       | way[w].st = W_ACCUM)
  ==>
  begin
    if way[w].st = W_INVALID | way[w].st = W_CLEAN then
      way[w].st := W_FILLING;
      way[w].tag := req[r].line;
      req[r].st := RQ_NEEDAR;
    else
      way[w].st := W_EVICTING;
      way[w].claim := r;
      req[r].st := RQ_EVWAIT;
    end;
    if hold & holder = r then
      hold := false;
      undefine holder;
    end;
  end;
end;

ruleset r: Rid do
  rule "waiting miss holds its set"
    req[r].st = RQ_NEEDWAY & !hold
    & !(exists w: WayIndex do
          !Pinned(w) & (way[w].st = W_INVALID | way[w].st = W_CLEAN
                        | way[w].st = W_DIRTY | way[w].st = W_ACCUM) end)
  ==>
  begin
    hold := true;
    holder := r;
  end;
end;

-- MEMORY READS

ruleset r: Rid do
  rule "miss sends AR"
    req[r].st = RQ_NEEDAR & (VARIANT = 5 | !WriteBusy(req[r].line))
  ==>
  begin
    req[r].st := RQ_INAR;
  end;
end;

ruleset r: Rid; e: boolean do
  rule "memory returns a read"
    req[r].st = RQ_INAR & pipeCount < PIPE & (!e | errors < ERRORS)
    & (req[r].op = OP_READ | !WaySlotInPipe(FindWay(req[r].line)))
  ==>
  var w: WayOption;
      l: Line;
      s: SlotOption;
  begin
    l := req[r].line;
    if e then
      errors := errors + 1;
    end;
    if req[r].op = OP_READ then
      Issue(K_RDRET, r, 0, l);
      pipe[pipeCount - 1].failed := e;
      pipe[pipeCount - 1].ver := mem[l].ver;
      pipe[pipeCount - 1].poison := mem[l].poison | e | contain;
      if e then
        if VARIANT = 9 then
          s := FreeSlot(C_REQ);
          if s = SLOTS then
            error "READ return with SLVERR found no write slot";
          end;
          Reserve(s, C_REQ, l);
          wslot[s].rid := r;
          wslot[s].ver := ref[l].ver;
          wslot[s].poison := true;
          pipe[pipeCount - 1].slot := s;
          req[r].st := RQ_WRITING;
        else
          req[r].st := RQ_READY;
          req[r].pwr := true;
          PushReady(r);
        end;
      else
        req[r].st := RQ_INPIPE;
        Release(r);
      end;
    else
      w := FindWay(l);
      assert w != WAYS "fill without a Filling way";
      assert way[w].st = W_FILLING "fill for a way that is not Filling";
      Issue(K_FILL, r, w, l);
      pipe[pipeCount - 1].failed := e;
      pipe[pipeCount - 1].ver := mem[l].ver;
      pipe[pipeCount - 1].poison := mem[l].poison | e | contain;
      if mem[l].poison | e | contain then
        way[w].st := W_DIRTY;
      elsif req[r].op = OP_POSTED then
        way[w].st := W_ACCUM;
      else
        way[w].st := W_DIRTY;
      end;
      if req[r].op = OP_POSTED then
        flush[HostOf(r)].pending[req[r].epoch] :=
          flush[HostOf(r)].pending[req[r].epoch] - 1;
      end;
      req[r].st := RQ_INPIPE;
      Release(r);
    end;
  end;
end;

-- EVICTION SLOT

ruleset w: WayIndex do
  rule "eviction slot issues"
    way[w].st = W_EVICTING & pipeCount < PIPE & FreeSlot(C_WB) != SLOTS
  ==>
  var s: Slot;
      c: Rid;
      b: Rid;
      old: Line;
  begin
    s := FreeSlot(C_WB);
    old := way[w].tag;
    Reserve(s, C_WB, old);
    Issue(K_EVWB, 0, w, old);
    undefine pipe[pipeCount - 1].rid;
    pipe[pipeCount - 1].slot := s;
    for h: Host do
      if way[w].flushwait[h] then
        flush[h].mask[s] := true;
        way[w].flushwait[h] := false;
      end;
    end;

    c := way[w].claim;
    assert req[c].st = RQ_EVWAIT "eviction for a miss that is not waiting";
    way[w].tag := req[c].line;
    way[w].st := W_FILLING;
    undefine way[w].claim;
    undefine way[w].after;
    req[c].st := RQ_NEEDAR;

    if !isundefined(way[w].blocked) then
      b := way[w].blocked;
      undefine way[w].blocked;
      assert req[b].st = RQ_BLOCKED "wake for an owner that is not blocked";
      StartOwner(b);
    end;
  end;
end;

-- READY FIFO HEAD AT D0

rule "ready owner issues"
  readyCount > 0 & pipeCount < PIPE
==>
var r: Rid;
    w: WayOption;
    s: SlotOption;
    h: Host;
begin
  r := ready[0];
  h := HostOf(r);
  alias q: req[r] do
    if q.wmiss | q.pwr then
      s := FreeSlot(C_REQ);
      if s != SLOTS then
        PopReady();
        Reserve(s, C_REQ, q.line);
        wslot[s].rid := r;
        if q.wmiss then
          Issue(K_WRMISS, r, 0, q.line);
        else
          Issue(K_PWB, r, 0, q.line);
        end;
        pipe[pipeCount - 1].slot := s;
        q.st := RQ_WRITING;
      end;
    else
      w := FindWay(q.line);
      assert w != WAYS "ready owner lost its cache entry";
      assert way[w].st = W_CLEAN | way[w].st = W_DIRTY | way[w].st = W_ACCUM
           | way[w].st = W_FOLDING "lock entry copy of the line state is stale";
      if way[w].st = W_ACCUM & q.op != OP_POSTED then
        way[w].st := W_FOLDING;
        way[w].after := W_DIRTY;
        Issue(K_FOLD, r, w, q.line);
      else
        OpState(w, q.op);
        Issue(K_OP, r, w, q.line);
        PopReady();
        if q.op = OP_POSTED then
          flush[h].pending[q.epoch] := flush[h].pending[q.epoch] - 1;
        end;
        q.st := RQ_INPIPE;
        Release(r);
      end;
    end;
  end;
end;

rule "pipeline slot reaches D7"
  pipeCount > 0
==>
begin
  Complete();
end;

-- WRITE SLOTS AND MEMORY WRITES

ruleset s: Slot do
  rule "write slot sends AW and W"
    wslot[s].busy & wslot[s].phase = WS_DATA & !AwHeld(s)
    & (VARIANT != 8 | wfifo[0] = s)
  ==>
  begin
    if VARIANT = 7 | VARIANT = 8 then
      assert wfifo[0] = s "W beat taken from another slot's data";
      for i: 0..2*SLOTS-1 do
        if i + 1 < wfifoCount then
          wfifo[i] := wfifo[i + 1];
        end;
      end;
      wfifoCount := wfifoCount - 1;
      undefine wfifo[wfifoCount];
    end;
    wslot[s].phase := WS_AW;
    wslot[s].ahead := pipeCount;
  end;
end;

ruleset s: Slot; e: boolean do
  rule "memory answers a write"
    wslot[s].busy & wslot[s].phase = WS_AW & wslot[s].ahead = 0
    & (!e | errors < ERRORS)
  ==>
  var l: Line;
      r: Rid;
      w: WayOption;
  begin
    l := wslot[s].line;
    if !e then
      if wslot[s].partial then
        assert contain | mem[l].ver = wslot[s].expect "partial write merged onto stale memory";
        mem[l].ver := wslot[s].ver;
        if VARIANT = 6 then
          mem[l].poison := wslot[s].poison;
        else
          mem[l].poison := mem[l].poison | wslot[s].poison;
        end;
      else
        mem[l].ver := wslot[s].ver;
        mem[l].poison := wslot[s].poison;
      end;
      if wslot[s].class = C_REQ then
        r := wslot[s].rid;
        if !req[r].resp then
          Respond(r);
        end;
        Release(r);
        Finish(r);
      end;
      FreeWriteSlot(s);
    else
      errors := errors + 1;
      for h: Host do
        if flush[h].mask[s] then
          flush[h].failed := true;
        end;
      end;
      w := FindWay(l);
      if wslot[s].class = C_WB & w != WAYS & way[w].st != W_FILLING then
        if way[w].st = W_CLEAN then
          way[w].st := W_DIRTY;
        end;
      else
        PoisonAfterPipe(l);
      end;
      if wslot[s].class = C_REQ & VARIANT = 11 then
        r := wslot[s].rid;
        Respond(r);
        Release(r);
        Finish(r);
        FreeWriteSlot(s);
      elsif !wslot[s].retried then
        wslot[s].retried := true;
        wslot[s].poison := true;
        undefine wslot[s].ahead;
        DataReady(s);
      else
        if VARIANT != 10 then
          contain := true;
        end;
        if wslot[s].class = C_REQ then
          r := wslot[s].rid;
          if !req[r].resp then
            Respond(r);
          end;
          Release(r);
          Finish(r);
        end;
        FreeWriteSlot(s);
      end;
    end;
  end;
end;

-- FLUSH

ruleset r: Rid do
  rule "FLUSH barrier drains"
    req[r].st = RQ_FLDRAIN & flush[HostOf(r)].pending[req[r].epoch] = 0
  ==>
  begin
    req[r].st := RQ_FLWALK;
    flush[HostOf(r)].walk := 0;
  end;

  rule "FLUSH walk visits a way"
    req[r].st = RQ_FLWALK & flush[HostOf(r)].walk != WAYS
    & (pipeCount < PIPE & FreeSlot(C_WB) != SLOTS
       | !(way[flush[HostOf(r)].walk].st = W_DIRTY
           | way[flush[HostOf(r)].walk].st = W_ACCUM
           | way[flush[HostOf(r)].walk].st = W_FOLDING & VARIANT != 2))
  ==>
  var h: Host;
      w: WayIndex;
      s: Slot;
  begin
    h := HostOf(r);
    w := flush[h].walk;
    if way[w].st = W_DIRTY | way[w].st = W_ACCUM
       | way[w].st = W_FOLDING & VARIANT != 2 then
        s := FreeSlot(C_WB);
        Reserve(s, C_WB, way[w].tag);
        wslot[s].walk := true;
        flush[h].mask[s] := true;
        Issue(K_WALKWB, 0, w, way[w].tag);
        undefine pipe[pipeCount - 1].rid;
        pipe[pipeCount - 1].slot := s;
        if way[w].st = W_DIRTY then
          way[w].st := W_CLEAN;
        elsif way[w].st = W_ACCUM then
          pipe[pipeCount - 1].fold := true;
          way[w].st := W_FOLDING;
          way[w].after := W_CLEAN;
        else
          way[w].after := W_CLEAN;
        end;
    elsif way[w].st = W_EVICTING & VARIANT != 3 then
      way[w].flushwait[h] := true;
    end;
    flush[h].walk := flush[h].walk + 1;
    if flush[h].walk = WAYS then
      for o: Slot do
        if wslot[o].busy & wslot[o].class = C_WB then
          flush[h].mask[o] := true;
        end;
      end;
      undefine flush[h].walk;
      req[r].st := RQ_FLWAIT;
    end;
  end;

  rule "FLUSH completes"
    req[r].st = RQ_FLWAIT
    & (forall s: Slot do !flush[HostOf(r)].mask[s] end)
    & (forall w: WayIndex do !way[w].flushwait[HostOf(r)] end)
  ==>
  var h: Host;
  begin
    h := HostOf(r);
    if !flush[h].failed & !contain then
      for l: Line do
        if !ref[l].poison then
          assert flush[h].need[req[r].epoch][l] <= mem[l].ver
            "FLUSH completed before an earlier reduction reached memory";
        end;
      end;
    end;
    for l: Line do
      flush[h].need[req[r].epoch][l] := 0;
    end;
    flush[h].failed := false;
    Respond(r);
    Finish(r);
  end;
end;

-- QUIESCENCE

rule "idle"
  Quiet()
==>
begin
end;

invariant "at most one owner and one lock entry per line"
  forall l: Line do
    (forall a: Rid do forall b: Rid do
       (a != b & Owner(a) & Owner(b)) -> (req[a].line != l | req[b].line != l) end end)
    & (forall i: LockId do forall j: LockId do
       (i != j & lock[i].valid & lock[j].valid) -> (lock[i].line != l | lock[j].line != l) end end)
  end;

invariant "lock owner agrees with the request"
  forall k: LockId do
    (lock[k].valid & !lock[k].closing)
      -> (Owner(lock[k].owner) & req[lock[k].owner].line = lock[k].line)
  end;

invariant "request writes leave the reserved write slots free"
  RequestSlots() <= SLOTS - RESERVE;

invariant "memory image matches the sequential model at quiescence"
  Quiet() ->
  forall l: Line do
    ref[l].poison | contain
    | (FindWay(l) != WAYS & (way[FindWay(l)].st = W_DIRTY | way[FindWay(l)].st = W_ACCUM)
       & way[FindWay(l)].ver = ref[l].ver)
    | ((FindWay(l) = WAYS | way[FindWay(l)].st = W_CLEAN) & mem[l].ver = ref[l].ver)
  end;
