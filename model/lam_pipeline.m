-- Cycle-level model of one slice: intake, lock table, tag states and the D0 to D8 data pipeline.

const
  HOSTS: 2;
  LINES: 2;           -- all lines map to one cache set
  WAYS: 1;
  LOCKS: 2;
  REQS: 2;            -- requests host 0 sends in a run
  REQS1: 1;           -- requests host 1 sends in a run
  VARIANT: 0;         -- 0 is the specified design, others remove one rule

  -- Variants (make variants expects each to fail):
  --   1  no D8 forwarding register
  --   2  FP producers set a spacing of one cycle
  --   3  Intake 2 does not see a D0 free in the same cycle
  --   4  Intake 3 does not see the eviction slot's tag change in the same cycle
  --   5  Intake 1 does not see the allocation made in Intake 2

  NREQ: REQS + REQS1;
  STAGES: 9;          -- D0 to D8
  FPGAP: 4;           -- issue spacing set by an FP producer
  INTGAP: 1;          -- issue spacing set by every other slot

type
  Host: 0..HOSTS-1;
  Line: 0..LINES-1;
  WayIndex: 0..WAYS-1;
  WayOption: 0..WAYS;
  LockId: 0..LOCKS-1;
  LockOption: 0..LOCKS;
  Rid: 0..NREQ-1;
  RidOption: 0..NREQ;     -- NREQ means none
  Count: 0..REQS;
  Version: 0..NREQ+1;
  Stage: 0..STAGES-1;
  Gap: 0..FPGAP;

  Op: enum { OP_READ, OP_INT, OP_FP };

  ReqState: enum {
    RQ_IDLE, RQ_INTAKE, RQ_WAITER, RQ_PUSH, RQ_READY, RQ_BLOCKED, RQ_NEEDWAY,
    RQ_EVWAIT, RQ_NEEDAR, RQ_INAR, RQ_INPIPE, RQ_DONE };

  WayState: enum { W_INVALID, W_FILLING, W_CLEAN, W_DIRTY, W_EVICTING };

  SlotKind: enum { K_OP, K_FILL, K_RDRET, K_EVWB };

  Request: record
    st: ReqState;
    op: Op;
    line: Line;
    gseq: RidOption;
    lock: LockId;
  end;

  LockEntry: record
    valid: boolean;
    line: Line;
    owner: Rid;
    waiters: array [Rid] of Rid;
    count: RidOption;
  end;

  CacheWay: record
    st: WayState;
    tag: Line;
    claim: Rid;
    blocked: Rid;
  end;

  PipeSlot: record
    valid: boolean;
    kind: SlotKind;
    rid: Rid;
    op: Op;
    way: WayIndex;
    line: Line;
    ram: Version;         -- cache RAM word read at D1
    operand: Version;
    result: Version;
  end;

  IntakeStage: record
    rid: RidOption;
    found: LockOption;    -- lock set snapshot taken in Intake 1
  end;

var
  req: array [Rid] of Request;
  issued: array [Host] of Count;
  i1: IntakeStage;
  i2: IntakeStage;
  i3: IntakeStage;
  lock: array [LockId] of LockEntry;
  way: array [WayIndex] of CacheWay;
  gap: array [WayIndex] of Gap;
  ram: array [WayIndex] of Version;
  ready: array [LockId] of Rid;
  readyCount: LockOption;
  pipe: array [Stage] of PipeSlot;
  mem: array [Line] of Version;
  ref: array [Line] of Version;
  granted: array [Line] of RidOption;
  executed: array [Line] of RidOption;
  tick: boolean;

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

function Modifies(p: PipeSlot): boolean;
begin
  return p.valid & (p.kind = K_FILL | p.kind = K_OP & p.op != OP_READ);
end;

-- First stage at which a producer's line value can be forwarded.
function ResultStage(p: PipeSlot): Stage;
begin
  if p.op = OP_FP then
    return 6;
  end;
  return 3;
end;

function SlotGap(kind: SlotKind; o: Op): Gap;
begin
  if (kind = K_OP | kind = K_FILL) & o = OP_FP & VARIANT != 2 then
    return FPGAP;
  end;
  return INTGAP;
end;

function Owner(r: Rid): boolean;
begin
  return req[r].st = RQ_PUSH | req[r].st = RQ_READY | req[r].st = RQ_BLOCKED
       | req[r].st = RQ_NEEDWAY | req[r].st = RQ_EVWAIT | req[r].st = RQ_NEEDAR
       | req[r].st = RQ_INAR;
end;

function ReadHeld(l: Line): boolean;
begin
  return exists s: 0..7 do
    pipe[s].valid & pipe[s].kind = K_EVWB & pipe[s].line = l end;
end;

function Quiet(): boolean;
begin
  return (forall h: Host do issued[h] = Limit(h) end)
       & (forall r: Rid do req[r].st = RQ_DONE end)
       & (forall s: Stage do !pipe[s].valid end);
end;

-- OWNERSHIP

procedure StartOwner(r: Rid; w: WayOption);
begin
  if w = WAYS then
    if req[r].op = OP_READ then
      req[r].st := RQ_NEEDAR;
    else
      req[r].st := RQ_NEEDWAY;
    end;
  else
    switch way[w].st
    case W_EVICTING:
      assert isundefined(way[w].blocked) "second owner blocked on one eviction";
      way[w].blocked := r;
      req[r].st := RQ_BLOCKED;
    case W_FILLING:
      error "new owner found its line Filling";
    else
      req[r].st := RQ_PUSH;
    end;
  end;
end;

procedure FreeLockEntry(k: LockId);
begin
  undefine lock[k];
  lock[k].valid := false;
  lock[k].count := 0;
end;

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
    StartOwner(n, FindWay(req[n].line));
  else
    FreeLockEntry(k);
  end;
end;

procedure Issue(kind: SlotKind; r: Rid; w: WayIndex; l: Line);
begin
  assert gap[w] = 0 "slot issued inside its entry's spacing";
  pipe[0].valid := true;
  pipe[0].kind := kind;
  pipe[0].rid := r;
  pipe[0].op := req[r].op;
  pipe[0].way := w;
  pipe[0].line := l;
  gap[w] := SlotGap(kind, req[r].op);
end;

-- D7

procedure Writeback(p: PipeSlot);
var r: Rid;
    l: Line;
begin
  if p.kind = K_EVWB then
    assert p.operand = ref[p.line] "writeback data differs from the sequential model";
    mem[p.line] := p.operand;
    return;
  end;
  r := p.rid;
  l := req[r].line;
  assert req[r].gseq = executed[l] "operation out of lock-grant order";
  executed[l] := executed[l] + 1;
  assert p.operand = ref[l] "value differs from the sequential model";
  if p.op != OP_READ then
    ref[l] := ref[l] + 1;
    ram[p.way] := p.result;
  end;
  req[r].st := RQ_DONE;
end;

-- D2 operand select by cache entry, youngest source first.
procedure Forward();
var found: boolean;
begin
  alias c: pipe[2] do
    if !c.valid | c.kind = K_FILL | c.kind = K_RDRET then
      return;
    end;
    found := false;
    for s: 3..7 do
      if !found & Modifies(pipe[s]) & pipe[s].way = c.way then
        assert s >= ResultStage(pipe[s]) "forwarded a result that is not ready";
        c.operand := pipe[s].result;
        found := true;
      end;
    end;
    if !found & Modifies(pipe[8]) & pipe[8].way = c.way & VARIANT != 1 then
      c.operand := pipe[8].result;
      found := true;
    end;
    if !found then
      c.operand := c.ram;
    end;
    if c.kind = K_OP & c.op != OP_READ then
      c.result := c.operand + 1;
    end;
  end;
end;

-- STARTSTATE

startstate
begin
  undefine req;
  for r: Rid do
    req[r].st := RQ_IDLE;
  end;
  for h: Host do
    issued[h] := 0;
  end;
  i1.rid := NREQ;
  undefine i1.found;
  i2 := i1;
  i3 := i1;
  for k: LockId do
    FreeLockEntry(k);
  end;
  undefine way;
  for w: WayIndex do
    way[w].st := W_INVALID;
    gap[w] := 0;
    ram[w] := 0;
  end;
  undefine ready;
  readyCount := 0;
  undefine pipe;
  for s: Stage do
    pipe[s].valid := false;
  end;
  for l: Line do
    mem[l] := 0;
    ref[l] := 0;
    granted[l] := 0;
    executed[l] := 0;
  end;
  tick := false;
end;

-- ONE CLOCK CYCLE
-- The grant choice is the request the arbiter passes to Intake 1 (g = HOSTS
-- for none), and ret says whether memory returns the oldest read this cycle.

ruleset g: 0..HOSTS; o: Op; l: Line; ret: boolean do
  rule "clock"
    (g = HOSTS & o = OP_READ & l = 0
     | g < HOSTS & issued[g] < Limit(g)
       & (i1.rid = NREQ | i2.rid = NREQ | i2.found != LOCKS | FreeLock() != LOCKS))
  ==>
  var r: Rid;
      w: WayOption;
      k: LockOption;
      n: RidOption;
      evicted: WayOption;
      evictedLine: Line;
      stall: boolean;
  begin
    evicted := WAYS;

    -- advance D0..D7 into D1..D8
    for s: Stage do
      if s < STAGES - 1 then
        pipe[STAGES - 1 - s] := pipe[STAGES - 2 - s];
      end;
    end;
    undefine pipe[0];
    pipe[0].valid := false;

    -- D1 read, D2 select, D7 write
    if pipe[1].valid & (pipe[1].kind = K_OP | pipe[1].kind = K_EVWB) then
      pipe[1].ram := ram[pipe[1].way];
    end;
    Forward();
    if pipe[7].valid then
      Writeback(pipe[7]);
    end;

    -- D0: memory return, eviction slot, ready FIFO head
    n := NREQ;
    if ret then
      for x: Rid do
        if n = NREQ & req[x].st = RQ_INAR then
          n := x;
        end;
      end;
    end;
    if n != NREQ then
      r := n;
      if req[r].op = OP_READ then
        pipe[0].valid := true;
        pipe[0].kind := K_RDRET;
        pipe[0].rid := r;
        pipe[0].op := OP_READ;
        pipe[0].line := req[r].line;
      else
        w := FindWay(req[r].line);
        assert w != WAYS & way[w].st = W_FILLING "fill for a way that is not Filling";
        Issue(K_FILL, r, w, req[r].line);
        way[w].st := W_DIRTY;
      end;
      pipe[0].operand := mem[req[r].line];
      if req[r].op != OP_READ then
        pipe[0].result := pipe[0].operand + 1;
      end;
      req[r].st := RQ_INPIPE;
      Release(r);
    else
      for v: WayIndex do
        if !pipe[0].valid & way[v].st = W_EVICTING & gap[v] = 0 then
          evictedLine := way[v].tag;
          Issue(K_EVWB, way[v].claim, v, evictedLine);
          pipe[0].op := OP_READ;
          evicted := v;
          r := way[v].claim;
          assert req[r].st = RQ_EVWAIT "eviction for a miss that is not waiting";
          way[v].tag := req[r].line;
          way[v].st := W_FILLING;
          undefine way[v].claim;
          req[r].st := RQ_NEEDAR;
          if !isundefined(way[v].blocked) then
            n := way[v].blocked;
            undefine way[v].blocked;
            StartOwner(n, WAYS);
          end;
        end;
      end;
      if !pipe[0].valid & readyCount > 0 then
        r := ready[0];
        w := FindWay(req[r].line);
        assert w != WAYS "ready owner lost its cache entry";
        assert way[w].st = W_CLEAN | way[w].st = W_DIRTY "lock entry copy of the line state is stale";
        for i: LockId do
          if i + 1 < readyCount then
            ready[i] := ready[i + 1];
          end;
        end;
        readyCount := readyCount - 1;
        undefine ready[readyCount];
        Issue(K_OP, r, w, req[r].line);
        if req[r].op != OP_READ then
          way[w].st := W_DIRTY;
        end;
        req[r].st := RQ_INPIPE;
        Release(r);
      end;
    end;

    -- victim choice for the oldest miss
    n := NREQ;
    for x: Rid do
      if n = NREQ & req[x].st = RQ_NEEDWAY then
        n := x;
      end;
    end;
    if n != NREQ then
      for v: WayIndex do
        if req[n].st = RQ_NEEDWAY & !Pinned(v)
           & (way[v].st = W_INVALID | way[v].st = W_CLEAN | way[v].st = W_DIRTY) then
          if way[v].st = W_DIRTY then
            way[v].st := W_EVICTING;
            way[v].claim := n;
            req[n].st := RQ_EVWAIT;
          else
            way[v].st := W_FILLING;
            way[v].tag := req[n].line;
            req[n].st := RQ_NEEDAR;
          end;
        end;
      end;
    end;

    -- AR for misses with no writeback of their line in flight
    for x: Rid do
      if req[x].st = RQ_NEEDAR & !ReadHeld(req[x].line) then
        req[x].st := RQ_INAR;
      end;
    end;

    -- Intake 3: tag lookup of a new owner
    if i3.rid != NREQ then
      r := i3.rid;
      if req[r].st = RQ_INTAKE then
        w := FindWay(req[r].line);
        if VARIANT = 4 & evicted != WAYS & req[r].line = evictedLine then
          -- lookup read the tag state from before this cycle's eviction slot
          way[evicted].blocked := r;
          req[r].st := RQ_BLOCKED;
        else
          StartOwner(r, w);
        end;
      end;
      i3.rid := NREQ;
    end;

    -- Intake 2: allocate or append
    stall := false;
    if i2.rid != NREQ then
      r := i2.rid;
      k := i2.found;
      if k != LOCKS & VARIANT != 3 then
        if !(lock[k].valid & lock[k].line = req[r].line) then
          k := LOCKS;
        end;
      end;
      if k != LOCKS then
        lock[k].waiters[lock[k].count] := r;
        lock[k].count := lock[k].count + 1;
        req[r].lock := k;
        req[r].st := RQ_WAITER;
        req[r].gseq := granted[req[r].line];
        granted[req[r].line] := granted[req[r].line] + 1;
        i2.rid := NREQ;
        undefine i2.found;
      else
        k := FreeLock();
        if k = LOCKS then
          stall := true;
        else
          lock[k].valid := true;
          lock[k].line := req[r].line;
          lock[k].owner := r;
          lock[k].count := 0;
          req[r].lock := k;
          req[r].gseq := granted[req[r].line];
          granted[req[r].line] := granted[req[r].line] + 1;
          i3.rid := r;
          i2.rid := NREQ;
          undefine i2.found;
        end;
      end;
    end;

    -- Intake 1: lock set snapshot, with this cycle's updates bypassed
    if !stall & i1.rid != NREQ then
      r := i1.rid;
      if VARIANT = 5 & i2.rid = NREQ & i3.rid != NREQ
         & req[i3.rid].line = req[r].line then
        -- no bypass of the allocation just made in Intake 2
        i2.found := LOCKS;
      else
        i2.found := FindLock(req[r].line);
      end;
      i2.rid := r;
      i1.rid := NREQ;
    end;

    -- arbiter grant
    if g < HOSTS then
      assert i1.rid = NREQ "arbiter granted into a stalled intake";
      r := g * REQS + issued[g];
      issued[g] := issued[g] + 1;
      req[r].st := RQ_INTAKE;
      req[r].op := o;
      req[r].line := l;
      i1.rid := r;
    end;

    -- spacing counters and ready FIFO pushes
    for v: WayIndex do
      if gap[v] > 0 then
        gap[v] := gap[v] - 1;
      end;
    end;
    for x: Rid do
      if req[x].st = RQ_PUSH then
        w := FindWay(req[x].line);
        if gap[w] = 0 then
          ready[readyCount] := x;
          readyCount := readyCount + 1;
          req[x].st := RQ_READY;
        end;
      end;
    end;
  end;
end;

invariant "at most one owner and one lock entry per line"
  forall l: Line do
    (forall a: Rid do forall b: Rid do
       (a != b & Owner(a) & Owner(b)) -> (req[a].line != l | req[b].line != l) end end)
    & (forall i: LockId do forall j: LockId do
       (i != j & lock[i].valid & lock[j].valid) -> (lock[i].line != l | lock[j].line != l) end end)
  end;

invariant "memory image matches the sequential model at quiescence"
  Quiet() ->
  forall l: Line do
    (FindWay(l) != WAYS & way[FindWay(l)].st = W_DIRTY & ram[FindWay(l)] = ref[l])
    | ((FindWay(l) = WAYS | way[FindWay(l)].st = W_CLEAN) & mem[l] = ref[l])
  end;

-- Every clock edge of a deadlocked slice leaves its state unchanged, which the
-- checker reports. This rule keeps the finished run from looking the same.
rule "idle"
  Quiet()
==>
begin
  tick := !tick;
end;
