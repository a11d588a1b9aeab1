-- Message-level model of back-invalidation in one slice: host caches, lock entries, snoop filter, BIs and timeouts.

const
  HOSTS: 2;
  LINES: 2;           -- both lines map to the one filter set
  REQS: 3;            -- requests host 0 sends in a run
  REQS1: 1;           -- requests host 1 sends in a run
  DEATHS: 1;          -- hosts that may stop answering in a run
  SLOW: 1;            -- timeouts in a run of a host that still answers
  RESETS: 1;          -- marks software may clear in a run
  VARIANT: 0;         -- 0 is the specified design, others remove one rule

  -- Variants (make variants expects each to fail):
  --   1  a line found Recalling records a hit, and mask writes skip the tag check
  --   2  the timeout counts from the host's acceptance of the BI
  --   3  an owner whose line is being recalled does not wait for the recall
  --   4  the host keeps a READ_S response that was outstanding when a BI arrived
  --   5  the host keeps a READ_S response that was outstanding when it sent EVICT
  --   6  a READ_S is granted without a filter way

  NREQ: REQS + REQS1;

type
  Host: 0..HOSTS-1;
  Line: scalarset(LINES);   -- also names the line's lock entry
  Rid: 0..NREQ-1;
  RidCount: 0..NREQ;
  Count: 0..REQS;
  Value: 0..1;              -- parity of the changes made to the line
  Gen: 0..1;

  Op: enum { OP_READ_S, OP_EVICT, OP_WRITE, OP_POSTED };

  ReqState: enum { RQ_IDLE, RQ_WAITER, RQ_OWNER, RQ_BIWAIT, RQ_RESP, RQ_DONE };

  FilterState: enum { F_INVALID, F_VALID, F_RECALLING };

  HostMask: array [Host] of boolean;

  Request: record
    st: ReqState;
    op: Op;
    line: Line;
    grant: boolean;       -- READ_S response
    value: Value;         -- READ_S response
    nokeep: boolean;      -- READ_S used once, not kept
  end;

  LockEntry: record
    valid: boolean;
    owner: Rid;
    waiters: array [Rid] of Rid;
    count: RidCount;
    hit: boolean;         -- the filter way holds this line and is pinned
    reserved: boolean;    -- way reserved, passes at the end of its recall
    mask: HostMask;       -- holders while the line is locked
  end;

  FilterWay: record
    st: FilterState;
    tag: Line;
    mask: HostMask;
  end;

  RecallSlot: record
    busy: boolean;
    line: Line;
    reserver: Line;
  end;

  BiMessage: record
    present: boolean;
    line: Line;
    gen: Gen;
  end;

  AckMessage: record
    present: boolean;
    gen: Gen;
    late: boolean;        -- its BI was taken as answered before it arrived
  end;

  -- One BI and one BI_ACK per source and host at most
  Channels: record
    lockBi: array [Line] of BiMessage;
    recallBi: BiMessage;
    lockAck: array [Line] of AckMessage;
    recallAck: AckMessage;
  end;

  Copy: record
    valid: boolean;
    value: Value;
  end;

var
  req: array [Rid] of Request;
  issued: array [Host] of Count;
  lock: array [Line] of LockEntry;
  lockGen: array [Line] of Gen;
  lockPending: array [Line] of HostMask;
  filter: FilterWay;
  recall: RecallSlot;
  recallGen: Gen;
  recallPending: HostMask;
  chan: array [Host] of Channels;
  cache: array [Host] of array [Line] of Copy;
  mem: array [Line] of Value;
  marked: HostMask;
  alive: HostMask;
  deaths: 0..DEATHS;
  slow: 0..SLOW;
  resets: 0..RESETS;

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

function Pinned(): boolean;
begin
  return filter.st = F_VALID & lock[filter.tag].valid & lock[filter.tag].hit;
end;

-- Holder masks drop marked hosts as they are read.
function Holders(m: HostMask): HostMask;
var out: HostMask;
begin
  for h: Host do
    out[h] := m[h] & !marked[h];
  end;
  return out;
end;

function Empty(m: HostMask): boolean;
begin
  return forall h: Host do !m[h] end;
end;

function NoHosts(): HostMask;
var out: HostMask;
begin
  for h: Host do
    out[h] := false;
  end;
  return out;
end;

function Outstanding(r: Rid): boolean;
begin
  return req[r].st = RQ_WAITER | req[r].st = RQ_OWNER | req[r].st = RQ_BIWAIT
       | req[r].st = RQ_RESP;
end;

function Recalled(l: Line): boolean;
begin
  return recall.busy & recall.line = l;
end;

function WillKeep(r: Rid): boolean;
begin
  return req[r].st = RQ_RESP & req[r].op = OP_READ_S & req[r].grant & !req[r].nokeep;
end;

-- A copy the host holds or will keep when its response arrives
function Keeps(h: Host; l: Line): boolean;
begin
  return cache[h][l].valid
       | exists r: Rid do HostOf(r) = h & WillKeep(r) & req[r].line = l end;
end;

function Tracked(h: Host; l: Line): boolean;
begin
  if lock[l].valid then
    if lock[l].hit & lock[l].mask[h] | lockPending[l][h] then
      return true;
    end;
  elsif filter.st = F_VALID & filter.tag = l & filter.mask[h] then
    return true;
  end;
  return Recalled(l) & recallPending[h];
end;

function Quiet(): boolean;
begin
  return (forall h: Host do issued[h] = Limit(h) end)
       & (forall r: Rid do req[r].st = RQ_DONE end)
       & !recall.busy
       & (forall h: Host do
            !chan[h].recallBi.present & !chan[h].recallAck.present
            & forall l: Line do
                !chan[h].lockBi[l].present & !chan[h].lockAck[l].present end
          end);
end;

-- HOST SIDE OF A BI

procedure Drop(h: Host; l: Line);
begin
  undefine cache[h][l];
  cache[h][l].valid := false;
end;

-- The host drops its copy, and every READ_S of the line it has outstanding is used once.
procedure Invalidate(h: Host; l: Line);
begin
  Drop(h, l);
  if VARIANT != 4 then
    for r: Rid do
      if HostOf(r) = h & Outstanding(r) & req[r].op = OP_READ_S & req[r].line = l then
        req[r].nokeep := true;
      end;
    end;
  end;
end;

procedure Queue(var m: BiMessage; l: Line; g: Gen);
begin
  assert !m.present "BI queued while the same source has one queued";
  m.present := true;
  m.line := l;
  m.gen := g;
end;

procedure Answer(var m: BiMessage; var a: AckMessage);
begin
  assert !a.present "second BI_ACK queued for one source";
  a.present := true;
  a.gen := m.gen;
  a.late := false;
  undefine m;
  m.present := false;
end;

-- Engine side of a BI_ACK. A late or stray one is dropped.
procedure Match(var a: AckMessage; var waiting: boolean; g: Gen);
begin
  if waiting & a.gen = g then
    assert !a.late "late BI_ACK taken as the answer to a later BI";
    waiting := false;
  else
    assert a.late "BI_ACK that names nothing pending and is not late";
  end;
  undefine a;
  a.present := false;
end;

-- A generation bit is compared only with the BIs and BI_ACKs of its own
-- source, so it is reset while none is in flight. This merges states that
-- differ only in history.
procedure Settle();
begin
  for l: Line do
    if Empty(lockPending[l])
       & (forall h: Host do !chan[h].lockBi[l].present & !chan[h].lockAck[l].present end) then
      lockGen[l] := 0;
    end;
  end;
  if Empty(recallPending)
     & (forall h: Host do !chan[h].recallBi.present & !chan[h].recallAck.present end) then
    recallGen := 0;
  end;
end;

-- A timeout marks the host. Every BI still pending for it is then taken as
-- answered and its queued BIs are dropped, so one failed host costs one timeout.
procedure Expire(var waiting: boolean; var m: BiMessage; var a: AckMessage);
begin
  if waiting & a.present then
    a.late := true;
  end;
  waiting := false;
  undefine m;
  m.present := false;
end;

procedure Mark(h: Host);
begin
  if alive[h] then
    slow := slow + 1;
  end;
  marked[h] := true;
  for l: Line do
    Expire(lockPending[l][h], chan[h].lockBi[l], chan[h].lockAck[l]);
  end;
  Expire(recallPending[h], chan[h].recallBi, chan[h].recallAck);
  Settle();
end;

-- LINE CHANGES

procedure Change(l: Line);
begin
  for h: Host do
    if !marked[h] then
      assert !cache[h][l].valid "host holds a copy while the line changes";
      assert !Keeps(h, l) "host will keep a response while the line changes";
    end;
  end;
  mem[l] := 1 - mem[l];
end;

-- LOCK ENTRIES AND FILTER

procedure FreeLockEntry(l: Line);
begin
  undefine lock[l];
  lock[l].valid := false;
end;

-- Every mask write carries its line and is dropped if the way holds another.
procedure MaskWrite(l: Line);
begin
  if filter.st = F_VALID & (filter.tag = l | VARIANT = 1) then
    filter.mask := lock[l].mask;
  end;
end;

procedure Release(r: Rid);
var l: Line;
    n: Rid;
begin
  l := req[r].line;
  assert lock[l].valid & lock[l].owner = r "release by a request that is not owner";
  if lock[l].count > 0 then
    n := lock[l].waiters[0];
    for i: Rid do
      if i + 1 < lock[l].count then
        lock[l].waiters[i] := lock[l].waiters[i + 1];
      end;
    end;
    lock[l].count := lock[l].count - 1;
    undefine lock[l].waiters[lock[l].count];
    lock[l].owner := n;
    req[n].st := RQ_OWNER;
  else
    assert !lock[l].reserved "lock entry freed with its way still reserved";
    if lock[l].hit then
      MaskWrite(l);
    end;
    FreeLockEntry(l);
  end;
end;

-- Filter lookup when a lock entry is allocated. The holder mask moves into
-- the lock entry while the line is locked.
procedure Lookup(l: Line);
begin
  if (filter.st = F_VALID | filter.st = F_RECALLING & VARIANT = 1) & filter.tag = l then
    lock[l].hit := true;
    lock[l].mask := Holders(filter.mask);
    if filter.st = F_VALID then
      filter.mask := NoHosts();
    end;
  end;
end;

procedure SendRecallBIs(targets: HostMask);
begin
  recallGen := 1 - recallGen;
  for h: Host do
    if targets[h] then
      assert !recallPending[h] "recall BI sent while the slot waits for that host";
      Queue(chan[h].recallBi, recall.line, recallGen);
      recallPending[h] := true;
    end;
  end;
end;

procedure SendLockBIs(l: Line; targets: HostMask);
begin
  lockGen[l] := 1 - lockGen[l];
  for h: Host do
    if targets[h] then
      assert !lockPending[l][h] "BI sent while the lock entry waits for that host";
      Queue(chan[h].lockBi[l], l, lockGen[l]);
      lockPending[l][h] := true;
    end;
  end;
end;

-- A READ_S whose lock entry has no way reserves one at intake. A victim with
-- holders is recalled first. A pinned or Recalling way is not taken.
procedure Reserve(l: Line);
begin
  if filter.st = F_INVALID
     | filter.st = F_VALID & !Pinned() & Empty(Holders(filter.mask)) then
    filter.st := F_VALID;
    filter.tag := l;
    filter.mask := NoHosts();
    lock[l].hit := true;
  elsif filter.st = F_VALID & !Pinned() then
    assert !recall.busy "recall slot busy with no way Recalling";
    recall.busy := true;
    recall.line := filter.tag;
    recall.reserver := l;
    filter.st := F_RECALLING;
    SendRecallBIs(Holders(filter.mask));
    lock[l].reserved := true;
  end;
end;

procedure Respond(r: Rid);
begin
  if req[r].op = OP_READ_S then
    req[r].st := RQ_RESP;
  else
    undefine req[r];
    req[r].st := RQ_DONE;
  end;
end;

-- STARTSTATE

startstate
begin
  undefine req;
  for r: Rid do
    req[r].st := RQ_IDLE;
  end;
  undefine chan;
  for h: Host do
    issued[h] := 0;
    marked[h] := false;
    alive[h] := true;
    for l: Line do
      Drop(h, l);
      chan[h].lockBi[l].present := false;
      chan[h].lockAck[l].present := false;
    end;
    chan[h].recallBi.present := false;
    chan[h].recallAck.present := false;
  end;
  for l: Line do
    FreeLockEntry(l);
    lockGen[l] := 0;
    lockPending[l] := NoHosts();
    mem[l] := 0;
  end;
  undefine filter;
  filter.st := F_INVALID;
  undefine recall;
  recall.busy := false;
  recallGen := 0;
  recallPending := NoHosts();
  deaths := 0;
  slow := 0;
  resets := 0;
end;

-- HOSTS

-- A host reads a line it holds from its own cache, and evicts only a line it
-- holds. Sending and intake are one step.
ruleset h: Host; o: Op; l: Line do
  rule "host sends a request"
    issued[h] < Limit(h)
    & (o != OP_READ_S | !cache[h][l].valid)
    & (o != OP_EVICT | cache[h][l].valid)
  ==>
  var r: Rid;
  begin
    r := h * REQS + issued[h];
    issued[h] := issued[h] + 1;
    req[r].op := o;
    req[r].line := l;
    if o = OP_READ_S then
      req[r].nokeep := false;
    end;

    if o = OP_EVICT then
      Drop(h, l);
      if VARIANT != 5 then
        for x: Rid do
          if HostOf(x) = h & Outstanding(x) & req[x].op = OP_READ_S
             & req[x].line = l then
            req[x].nokeep := true;
          end;
        end;
      end;
    end;

    -- intake
    if !lock[l].valid then
      lock[l].valid := true;
      lock[l].owner := r;
      lock[l].count := 0;
      lock[l].hit := false;
      lock[l].reserved := false;
      lock[l].mask := NoHosts();
      Lookup(l);
      req[r].st := RQ_OWNER;
    else
      lock[l].waiters[lock[l].count] := r;
      lock[l].count := lock[l].count + 1;
      req[r].st := RQ_WAITER;
    end;
    if o = OP_READ_S & !lock[l].hit & !lock[l].reserved & !marked[h] then
      Reserve(l);
    end;
  end;
end;

ruleset r: Rid do
  rule "host takes a response"
    req[r].st = RQ_RESP
  ==>
  var h: Host;
      l: Line;
  begin
    h := HostOf(r);
    l := req[r].line;
    if WillKeep(r) then
      cache[h][l].valid := true;
      cache[h][l].value := req[r].value;
    end;
    undefine req[r];
    req[r].st := RQ_DONE;
  end;
end;

-- A host answers at once, whatever it has outstanding.
ruleset h: Host; l: Line do
  rule "host takes a BI from a lock entry"
    chan[h].lockBi[l].present & alive[h]
  ==>
  begin
    Invalidate(h, l);
    Answer(chan[h].lockBi[l], chan[h].lockAck[l]);
  end;

  rule "host drops a copy silently"
    cache[h][l].valid
  ==>
  begin
    Drop(h, l);
  end;
end;

ruleset h: Host do
  rule "host takes a BI from the recall slot"
    chan[h].recallBi.present & alive[h]
  ==>
  begin
    Invalidate(h, chan[h].recallBi.line);
    Answer(chan[h].recallBi, chan[h].recallAck);
  end;

  rule "host stops answering"
    alive[h] & deaths < DEATHS
  ==>
  begin
    alive[h] := false;
    deaths := deaths + 1;
  end;

  -- Software resets a marked host and then clears its mark. By then every
  -- BI_ACK the host sent has arrived.
  rule "software resets a marked host"
    marked[h] & resets < RESETS
    & !chan[h].recallAck.present
    & (forall l: Line do !chan[h].lockAck[l].present end)
  ==>
  begin
    assert !chan[h].recallBi.present & !recallPending[h]
         & (forall l: Line do !chan[h].lockBi[l].present & !lockPending[l][h] end)
      "BI queued or pending for a marked host";
    for l: Line do
      Drop(h, l);
    end;
    for r: Rid do
      if HostOf(r) = h & Outstanding(r) & req[r].op = OP_READ_S then
        req[r].nokeep := true;
      end;
    end;
    alive[h] := true;
    marked[h] := false;
    resets := resets + 1;
  end;
end;

-- ENGINE

ruleset h: Host; l: Line do
  rule "engine takes a BI_ACK for a lock entry"
    chan[h].lockAck[l].present
  ==>
  begin
    Match(chan[h].lockAck[l], lockPending[l][h], lockGen[l]);
    Settle();
  end;

  -- The timeout counts from the cycle the BI was queued.
  rule "lock entry BI times out"
    lockPending[l][h] & (!alive[h] | slow < SLOW) & (VARIANT != 2 | !chan[h].lockBi[l].present)
  ==>
  begin
    Mark(h);
  end;
end;

ruleset h: Host do
  rule "engine takes a BI_ACK for the recall slot"
    chan[h].recallAck.present
  ==>
  begin
    Match(chan[h].recallAck, recallPending[h], recallGen);
    Settle();
  end;

  rule "recall BI times out"
    recallPending[h] & (!alive[h] | slow < SLOW) & (VARIANT != 2 | !chan[h].recallBi.present)
  ==>
  begin
    Mark(h);
  end;
end;

rule "recall ends"
  recall.busy & Empty(recallPending)
==>
var l: Line;
begin
  l := recall.reserver;
  assert lock[l].valid & lock[l].reserved "recall ends for a lock entry that is not waiting";
  filter.st := F_VALID;
  filter.tag := l;
  filter.mask := NoHosts();
  lock[l].reserved := false;
  lock[l].hit := true;
  undefine recall;
  recall.busy := false;
end;

-- An owner waits while its own line is being recalled, and a READ_S owner
-- also waits for a way its entry has reserved.
ruleset r: Rid do
  rule "owner goes ahead"
    req[r].st = RQ_OWNER
    & (VARIANT = 3 | !Recalled(req[r].line))
    & !(req[r].op = OP_READ_S & lock[req[r].line].reserved)
  ==>
  var h: Host;
      l: Line;
      targets: HostMask;
  begin
    h := HostOf(r);
    l := req[r].line;
    switch req[r].op
    case OP_READ_S:
      req[r].grant := (lock[l].hit | VARIANT = 6) & !marked[h];
      if lock[l].hit & req[r].grant then
        lock[l].mask[h] := true;
      end;
      req[r].value := mem[l];
      Release(r);
      Respond(r);

    case OP_EVICT:
      if lock[l].hit then
        lock[l].mask[h] := false;
      end;
      Release(r);
      Respond(r);

    case OP_WRITE, OP_POSTED:
      targets := NoHosts();
      if lock[l].hit then
        targets := Holders(lock[l].mask);
      end;
      if Empty(targets) then
        Change(l);
        if lock[l].hit then
          lock[l].mask := NoHosts();
        end;
        Release(r);
        Respond(r);
      else
        SendLockBIs(l, targets);
        req[r].st := RQ_BIWAIT;
      end;
    end;
  end;

  rule "owner's holders have answered"
    req[r].st = RQ_BIWAIT & Empty(lockPending[req[r].line])
  ==>
  var l: Line;
  begin
    l := req[r].line;
    Change(l);
    lock[l].mask := NoHosts();
    Release(r);
    Respond(r);
  end;
end;

-- QUIESCENCE

rule "idle"
  Quiet()
==>
begin
end;

invariant "every kept copy is listed as a holder"
  forall h: Host do forall l: Line do
    (!marked[h] & Keeps(h, l)) -> Tracked(h, l)
  end end;

invariant "kept copies equal memory"
  forall h: Host do
    !marked[h] ->
      ((forall l: Line do cache[h][l].valid -> cache[h][l].value = mem[l] end)
       & (forall r: Rid do
            (HostOf(r) = h & WillKeep(r)) -> req[r].value = mem[req[r].line] end))
  end;

-- A pending BI is in its channel or answered in flight, and nothing else is.
function InFlight(pend: boolean; m: BiMessage; a: AckMessage; g: Gen): boolean;
begin
  if pend then
    return m.present & m.gen = g & !a.present
         | !m.present & a.present & !a.late & a.gen = g;
  end;
  return !m.present & (!a.present | a.late);
end;

invariant "every pending BI has exactly one BI or BI_ACK in flight"
  forall h: Host do
    InFlight(recallPending[h], chan[h].recallBi, chan[h].recallAck, recallGen)
    & forall l: Line do
        InFlight(lockPending[l][h], chan[h].lockBi[l], chan[h].lockAck[l], lockGen[l])
      end
  end;

invariant "the filter way holds at most one line"
  forall i: Line do forall j: Line do
    (i != j & lock[i].valid & lock[j].valid)
      -> !((lock[i].hit | lock[i].reserved) & (lock[j].hit | lock[j].reserved))
  end end;

invariant "a lock entry hit names a way holding its line"
  forall l: Line do
    (lock[l].valid & lock[l].hit) -> (filter.st = F_VALID & filter.tag = l)
  end;

invariant "the recall slot matches the Recalling way"
  recall.busy = (filter.st = F_RECALLING)
  & (recall.busy -> recall.line = filter.tag);
