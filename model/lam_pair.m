-- Message-level model of two-line atomics: two slices, admission, locks, votes, the way wait and an extent update.

const
  HOSTS: 2;
  REQS: 1;            -- requests host 0 sends in a run
  REQS1: 1;           -- requests host 1 sends in a run
  ECCS: 1;            -- double-bit ECC errors in a run
  HALFERRS: 1;        -- intake errors on a single half of a pair in a run
  FILLERRS: 1;        -- fills of pair halves answered with an error in a run
  UPDATES: 1;         -- extent updates in a run
  MIX: true;          -- false leaves only single ATOMICs and CAS pairs that match

  NREQ: REQS + REQS1;

type
  Host: 0..HOSTS-1;
  Slice: scalarset(2);   -- PA[6], also the half of a pair
  Block: scalarset(2);   -- both blocks map to one cache set of one way in each slice
  Rid: 0..NREQ-1;
  RidCount: 0..NREQ;
  Count: 0..REQS;
  Version: 0..NREQ+1;
  Place: 0..2*NREQ+1;

  Choice: enum { C_READ, C_ATOMIC, C_PAIR_READ, C_PAIR_WRITE, C_PAIR_CAS };

  -- Singles are READ and ATOMIC, which stands for every operation that
  -- changes one line. Pairs are READ, WRITE and CAS.
  Op: enum { OP_READ, OP_ATOMIC, OP_WRITE, OP_CAS };

  HalfState: enum {
    H_NONE, H_QUEUED, H_INTAKE, H_WAITER, H_NEEDWAY, H_READY, H_PARKED,
    H_FINAL, H_DONE };

  Vote: enum { V_NONE, V_YES, V_NO };

  Data: record
    ver: Version;
    poison: boolean;
  end;

  Half: record
    st: HalfState;
    extent: boolean;      -- extent copy seen at intake, until the partner's
    read: boolean;        -- value returned to the host, READ and CAS only
    seen: Data;
    applied: boolean;
  end;

  Request: record
    sent: boolean;
    pair: boolean;
    op: Op;
    block: Block;
    slice: Slice;         -- singles only
    half: array [Slice] of Half;
    vote: array [Slice] of Vote;
    decided: boolean;
    yes: boolean;
    before: array [Slice] of Version;   -- line versions at the decision
    stamp: Version;                     -- version a changing pair writes
    crossing: Version;                  -- pair decided between the two reads, 0 if none
  end;

  LockEntry: record
    valid: boolean;
    owner: Rid;
    waiters: array [Rid] of Rid;
    count: RidCount;
  end;

  CacheWay: record
    valid: boolean;
    tag: Block;
    data: Data;
  end;

var
  req: array [Rid] of Request;
  issued: array [Host] of Count;
  intake: array [Slice] of array [Rid] of Rid;
  intakeCount: array [Slice] of RidCount;
  lock: array [Slice] of array [Block] of LockEntry;
  way: array [Slice] of CacheWay;
  mem: array [Slice] of array [Block] of Data;
  ref: array [Slice] of array [Block] of Data;
  nextVersion: Version;
  hold: array [Slice] of boolean;
  holder: array [Slice] of Rid;
  extent: array [Slice] of boolean;   -- atomics enabled, one RAM copy per slice
  pending: boolean;
  updates: 0..UPDATES;
  eccs: 0..ECCS;
  halfErrors: 0..HALFERRS;
  fillErrors: 0..FILLERRS;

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

function Has(r: Rid; s: Slice): boolean;
begin
  return req[r].sent & (req[r].pair | req[r].slice = s);
end;

function Finished(r: Rid): boolean;
begin
  return forall s: Slice do
    req[r].half[s].st = H_NONE | req[r].half[s].st = H_DONE end;
end;

function Changes(o: Op): boolean;
begin
  return o = OP_ATOMIC | o = OP_WRITE | o = OP_CAS;
end;

function NeedsWay(o: Op): boolean;
begin
  return o != OP_READ;
end;

function Cached(s: Slice; b: Block): boolean;
begin
  return way[s].valid & way[s].tag = b;
end;

function Current(s: Slice; b: Block): Data;
begin
  if Cached(s, b) then
    return way[s].data;
  end;
  return mem[s][b];
end;

function Matches(s: Slice; b: Block): boolean;
var d: Data;
begin
  d := Current(s, b);
  return d.poison = ref[s][b].poison & (d.poison | d.ver = ref[s][b].ver);
end;

function Pinned(s: Slice): boolean;
begin
  return way[s].valid & lock[s][way[s].tag].valid;
end;

function Owning(st: HalfState): boolean;
begin
  return st = H_NEEDWAY | st = H_READY | st = H_PARKED | st = H_FINAL;
end;

-- The host port keeps one queue per slice, in the host's order.
function AtHead(r: Rid; s: Slice): boolean;
begin
  return forall o: Rid do
    !(o < r & HostOf(o) = HostOf(r) & Has(o, s) & req[o].half[s].st = H_QUEUED) end;
end;

-- Admitted and without its trace record yet, which a half has at its
-- final slot
function Draining(r: Rid; s: Slice): boolean;
begin
  switch req[r].half[s].st
  case H_INTAKE, H_WAITER, H_NEEDWAY, H_READY, H_PARKED, H_FINAL:
    return true;
  else
    return false;
  end;
end;

-- A pair decided yes whose final slot on the line has not issued
function Unapplied(s: Slice; b: Block; o: Op): boolean;
begin
  return exists r: Rid do
    req[r].sent & req[r].pair & !Finished(r) & req[r].block = b & req[r].op = o
    & req[r].decided & req[r].yes & !req[r].half[s].applied
    & req[r].half[s].st != H_DONE end;
end;

function Queued(r: Rid; s: Slice): boolean;
begin
  return Has(r, s) & (req[r].half[s].st = H_INTAKE | req[r].half[s].st = H_WAITER
                      | Owning(req[r].half[s].st));
end;

-- Place in the order of service of the line: owner, waiters, then intake.
function PlaceOf(r: Rid; s: Slice): Place;
var b: Block;
begin
  b := req[r].block;
  if lock[s][b].valid then
    if lock[s][b].owner = r then
      return 0;
    end;
    for i: Rid do
      if i < lock[s][b].count then
        if lock[s][b].waiters[i] = r then
          return i + 1;
        end;
      end;
    end;
  end;
  for i: Rid do
    if i < intakeCount[s] then
      if intake[s][i] = r then
        return NREQ + 1 + i;
      end;
    end;
  end;
  error "queued request missing from its line and its intake";
  return 0;
end;

-- A pair not yet admitted
function Waiting(r: Rid): boolean;
begin
  return forall s: Slice do req[r].half[s].st = H_QUEUED end;
end;

function AllSent(): boolean;
begin
  return forall h: Host do issued[h] = Limit(h) end;
end;

function Quiet(): boolean;
begin
  return AllSent()
       & (forall r: Rid do forall s: Slice do
            req[r].half[s].st = H_NONE | req[r].half[s].st = H_DONE end end)
       & !pending;
end;

-- REFERENCE CHECKS

procedure CheckData(s: Slice; b: Block; d: Data);
begin
  assert d.poison = ref[s][b].poison "poison differs from the sequential model";
  if !d.poison then
    assert d.ver = ref[s][b].ver "value differs from the sequential model";
  end;
end;

-- A probe or read that took place before the decision. The line may have
-- been poisoned since, but its version cannot have changed.
procedure CheckSeen(s: Slice; b: Block; d: Data);
begin
  if d.poison then
    assert ref[s][b].poison "poison the sequential model does not have";
  else
    assert d.ver = ref[s][b].ver "value differs from the sequential model";
  end;
end;

-- A READ or CAS pair returns a value from each line. Singles on different
-- lines commute, so the two values stand at one point of the sequential
-- order unless a changing pair on the block was decided between the reads.
procedure NoteRead(r: Rid; s: Slice; d: Data);
begin
  alias q: req[r] do
    q.half[s].seen := d;
    q.half[s].read := true;
    for t: Slice do
      if t != s & q.half[t].read & q.crossing != 0 then
        if !d.poison & !q.half[t].seen.poison then
          assert (d.ver >= q.crossing) = (q.half[t].seen.ver >= q.crossing)
            "pair read one line before a pair and the other after it";
        end;
      end;
    end;
  end;
end;

-- Marks the pairs on the block that have read one line and not the other.
procedure NoteCrossing(r: Rid);
begin
  for o: Rid do
    if o != r & req[o].sent & req[o].pair & !Finished(o) & req[o].block = req[r].block
       & req[o].crossing = 0
       & (exists t: Slice do req[o].half[t].read end)
       & !(forall t: Slice do req[o].half[t].read end) then
      req[o].crossing := req[r].stamp;
    end;
  end;
end;

-- LOCKS

procedure FreeLockEntry(s: Slice; b: Block);
begin
  undefine lock[s][b];
  lock[s][b].valid := false;
  lock[s][b].count := 0;
end;

-- LAM_PAIR

-- A half that has not voted yet is still probed and then answered.
procedure Tell(r: Rid; s: Slice);
begin
  alias h: req[r].half[s] do
    switch h.st
    case H_PARKED:
      h.st := H_FINAL;
    case H_INTAKE, H_WAITER, H_NEEDWAY, H_READY, H_FINAL, H_DONE:
    else
      error "decision for a half in an unexpected state";
    end;
  end;
end;

procedure Decide(r: Rid);
begin
  alias q: req[r] do
    assert q.op != OP_READ "decision for a READ pair";
    q.decided := true;
    q.yes := forall s: Slice do q.vote[s] = V_YES end;
    if q.yes then
      for s: Slice do
        q.before[s] := ref[s][q.block].ver;
      end;
      if q.op = OP_CAS then
        for s: Slice do
          CheckSeen(s, q.block, q.half[s].seen);
        end;
      end;
      q.stamp := nextVersion;
      nextVersion := nextVersion + 1;
      for s: Slice do
        ref[s][q.block].ver := q.stamp;
        if q.op = OP_WRITE then
          ref[s][q.block].poison := false;
        end;
      end;
      NoteCrossing(r);
    end;
    for s: Slice do
      Tell(r, s);
    end;
  end;
end;

procedure Cast(r: Rid; s: Slice; yes: boolean);
begin
  alias q: req[r] do
    if q.decided then
      return;
    end;
    assert q.vote[s] = V_NONE "second vote from one half";
    if yes then
      q.vote[s] := V_YES;
    else
      q.vote[s] := V_NO;
    end;
    if !yes | forall t: Slice do q.vote[t] != V_NONE end then
      Decide(r);
    end;
  end;
end;

-- The probe is never the final slot. Only a yes vote on an undecided pair
-- waits for the decision.
procedure Probe(r: Rid; s: Slice; yes: boolean);
begin
  alias q: req[r] do
    if yes & !q.decided then
      q.half[s].st := H_PARKED;
    else
      q.half[s].st := H_FINAL;
    end;
    Cast(r, s, yes);
  end;
end;

procedure StartOwner(r: Rid; s: Slice);
begin
  alias q: req[r] do
    if q.op = OP_READ | Cached(s, q.block) then
      q.half[s].st := H_READY;
    else
      q.half[s].st := H_NEEDWAY;
    end;
  end;
end;

procedure Release(r: Rid; s: Slice);
var b: Block;
    n: Rid;
begin
  b := req[r].block;
  assert lock[s][b].valid & lock[s][b].owner = r "release by a request that is not owner";
  req[r].half[s].st := H_DONE;
  if lock[s][b].count > 0 then
    n := lock[s][b].waiters[0];
    for i: Rid do
      if i + 1 < lock[s][b].count then
        lock[s][b].waiters[i] := lock[s][b].waiters[i + 1];
      end;
    end;
    lock[s][b].count := lock[s][b].count - 1;
    undefine lock[s][b].waiters[lock[s][b].count];
    lock[s][b].owner := n;
    assert req[n].half[s].st = H_WAITER "lock passed to a request that is not waiting";
    StartOwner(n, s);
  else
    FreeLockEntry(s, b);
  end;
end;

-- A finished request keeps only what the guards read.
procedure Retire(r: Rid);
begin
  alias q: req[r] do
    undefine q.op;
    undefine q.block;
    if q.pair then
      undefine q.half;
      for s: Slice do
        q.half[s].st := H_DONE;
      end;
      undefine q.vote;
      undefine q.decided;
      undefine q.yes;
      undefine q.before;
      undefine q.stamp;
      undefine q.crossing;
    end;
  end;
end;

-- Both halves are done, so the pair's lam_pair entry is freed. A READ pair
-- has no decision.
procedure PairDone(r: Rid);
begin
  alias q: req[r] do
    if forall s: Slice do q.half[s].st = H_DONE end then
      if q.op != OP_READ then
        assert q.decided "pair finished without a decision";
      end;
      for s: Slice do
        assert q.half[s].applied = (q.op != OP_READ & q.yes & Changes(q.op))
          "pair changed one line and not the other";
      end;
      Retire(r);
    end;
  end;
end;

-- STARTSTATE

startstate
begin
  undefine req;
  for r: Rid do
    req[r].sent := false;
    for s: Slice do
      req[r].half[s].st := H_NONE;
    end;
  end;
  for h: Host do
    issued[h] := 0;
  end;
  undefine intake;
  undefine holder;
  for s: Slice do
    intakeCount[s] := 0;
    hold[s] := false;
    extent[s] := true;
    undefine way[s];
    way[s].valid := false;
    for b: Block do
      FreeLockEntry(s, b);
      mem[s][b].ver := 0;
      mem[s][b].poison := false;
      ref[s][b] := mem[s][b];
    end;
  end;
  nextVersion := 1;
  pending := false;
  updates := 0;
  eccs := 0;
  halfErrors := 0;
  fillErrors := 0;
end;

-- HOSTS

ruleset h: Host; c: Choice; b: Block; s: Slice do
  rule "host sends a request"
    issued[h] < Limit(h)
    & (MIX | c = C_ATOMIC | c = C_PAIR_CAS)
  ==>
  var r: Rid;
  begin
    r := h * REQS + issued[h];
    issued[h] := issued[h] + 1;
    alias q: req[r] do
      q.sent := true;
      q.block := b;
      q.pair := !(c = C_READ | c = C_ATOMIC);
      switch c
      case C_READ, C_PAIR_READ:
        q.op := OP_READ;
      case C_ATOMIC:
        q.op := OP_ATOMIC;
      case C_PAIR_WRITE:
        q.op := OP_WRITE;
      case C_PAIR_CAS:
        q.op := OP_CAS;
      end;
      if q.pair then
        for t: Slice do
          q.half[t].st := H_QUEUED;
          q.half[t].read := false;
          q.half[t].applied := false;
          q.vote[t] := V_NONE;
        end;
        q.decided := false;
        q.crossing := 0;
      else
        q.slice := s;
        q.half[s].st := H_QUEUED;
      end;
    end;
  end;
end;

-- ADMISSION
-- A pending extent update holds both halves of a pair before admission.

procedure Admit(r: Rid; s: Slice);
begin
  req[r].half[s].st := H_INTAKE;
  intake[s][intakeCount[s]] := r;
  intakeCount[s] := intakeCount[s] + 1;
end;

ruleset r: Rid do
  rule "arbiter grants a single request"
    req[r].sent & !req[r].pair & req[r].half[req[r].slice].st = H_QUEUED
    & AllSent() & AtHead(r, req[r].slice) & !pending & !hold[req[r].slice]
  ==>
  begin
    Admit(r, req[r].slice);
  end;

  rule "arbiters admit a pair in both slices"
    req[r].sent & req[r].pair & Waiting(r) & AllSent() & !pending
    & forall s: Slice do AtHead(r, s) & !hold[s] end
  ==>
  begin
    for s: Slice do
      Admit(r, s);
    end;
  end;
end;

-- INTAKE
-- Intake takes its slice's oldest admitted request. A half with an intake
-- error takes no lock and counts as a no vote.

ruleset s: Slice; e: boolean do
  rule "intake takes a request"
    intakeCount[s] > 0
    & (!e | req[intake[s][0]].pair & halfErrors < HALFERRS)
  ==>
  var r: Rid;
      b: Block;
      k: RidCount;
  begin
    r := intake[s][0];
    for i: Rid do
      if i + 1 < intakeCount[s] then
        intake[s][i] := intake[s][i + 1];
      end;
    end;
    intakeCount[s] := intakeCount[s] - 1;
    undefine intake[s][intakeCount[s]];

    alias q: req[r] do
      b := q.block;
      if q.pair then
        for o: Slice do
          if o != s then
            if q.half[o].st = H_INTAKE then
              q.half[s].extent := extent[s];
            else
              assert q.half[o].st = H_DONE | q.half[o].extent = extent[s]
                "halves of a pair checked against different extent values";
              undefine q.half[o].extent;
            end;
          end;
        end;
      end;
      if e then
        halfErrors := halfErrors + 1;
      end;

      if e | (q.op = OP_ATOMIC | q.op = OP_CAS) & !extent[s] then
        q.half[s].st := H_DONE;
        undefine q.half[s].extent;
        if q.pair then
          if q.op != OP_READ then
            Cast(r, s, false);
          end;
          PairDone(r);
        else
          Retire(r);
        end;
      else
        if lock[s][b].valid then
          k := lock[s][b].count;
          lock[s][b].waiters[k] := r;
          lock[s][b].count := k + 1;
          q.half[s].st := H_WAITER;
        else
          lock[s][b].valid := true;
          lock[s][b].owner := r;
          lock[s][b].count := 0;
          StartOwner(r, s);
        end;
      end;
    end;
  end;
end;

-- CACHE WAYS
-- A miss takes the way when it is not pinned. A fill always leaves the line
-- Dirty, so the victim's writeback and the fill are one event. A pair half
-- probes in its fill, and for a CAS half m is the outcome of the compare.

ruleset r: Rid; s: Slice; m: boolean; e: boolean do
  rule "miss takes the way"
    Has(r, s) & req[r].half[s].st = H_NEEDWAY & !Pinned(s)
    & (m | MIX & req[r].pair & req[r].op = OP_CAS)
    & (!e | req[r].pair & fillErrors < FILLERRS)
  ==>
  var b: Block;
      d: Data;
  begin
    b := req[r].block;
    if way[s].valid then
      mem[s][way[s].tag] := way[s].data;
    end;
    way[s].valid := true;
    way[s].tag := b;
    way[s].data := mem[s][b];
    if e then
      fillErrors := fillErrors + 1;
      way[s].data.poison := true;
      ref[s][b].poison := true;
    end;
    if hold[s] & holder[s] = r then
      hold[s] := false;
      undefine holder[s];
    end;

    if req[r].pair then
      d := way[s].data;
      CheckData(s, b, d);
      if req[r].op = OP_CAS then
        NoteRead(r, s, d);
        Probe(r, s, !d.poison & m);
      else
        Probe(r, s, !e);
      end;
    else
      StartOwner(r, s);
    end;
  end;
end;

ruleset r: Rid; s: Slice do
  rule "waiting single miss holds its set"
    Has(r, s) & !req[r].pair & req[r].half[s].st = H_NEEDWAY & Pinned(s) & !hold[s]
  ==>
  begin
    hold[s] := true;
    holder[s] := r;
  end;

  -- Stands for 64 cycles of waiting for a pinned way. The probe reads
  -- nothing and votes for a retry.
  rule "pair half gives up its way wait"
    Has(r, s) & req[r].pair & req[r].half[s].st = H_NEEDWAY & Pinned(s)
  ==>
  begin
    Probe(r, s, false);
  end;

  rule "parked half withdraws from a held set"
    Has(r, s) & req[r].pair & req[r].half[s].st = H_PARKED & !req[r].decided & hold[s]
  ==>
  begin
    req[r].vote[s] := V_NO;
    Decide(r);
  end;
end;

ruleset s: Slice do
  rule "double-bit ECC error poisons the cached line"
    way[s].valid & !way[s].data.poison & eccs < ECCS & Pinned(s)
    & req[lock[s][way[s].tag].owner].pair
  ==>
  begin
    eccs := eccs + 1;
    way[s].data.poison := true;
    if !Unapplied(s, way[s].tag, OP_WRITE) then
      ref[s][way[s].tag].poison := true;
    end;
  end;
end;

-- SLOTS
-- A ready owner issues its slot. A READ half's slot is its final slot, and
-- a WRITE or CAS half's is its probe. For a CAS half m is the outcome of the
-- compare.

ruleset r: Rid; s: Slice; m: boolean do
  rule "ready owner issues its slot"
    Has(r, s) & req[r].half[s].st = H_READY & (m | MIX & req[r].pair & req[r].op = OP_CAS)
  ==>
  var b: Block;
      d: Data;
  begin
    alias q: req[r] do
      b := q.block;
      d := Current(s, b);
      if NeedsWay(q.op) then
        assert Cached(s, b) "owner of a changing operation lost its way";
      end;
      CheckData(s, b, d);
      if !q.pair then
        if q.op = OP_ATOMIC & !d.poison then
          way[s].data.ver := nextVersion;
          ref[s][b].ver := nextVersion;
          nextVersion := nextVersion + 1;
        end;
        Release(r, s);
        Retire(r);
      else
        switch q.op
        case OP_READ:
          NoteRead(r, s, d);
          Release(r, s);
          PairDone(r);
        case OP_CAS:
          NoteRead(r, s, d);
          Probe(r, s, !d.poison & m);
        case OP_WRITE:
          Probe(r, s, true);
        end;
      end;
    end;
  end;
end;

-- FINAL SLOTS

ruleset r: Rid; s: Slice do
  rule "final slot issues"
    Has(r, s) & req[r].pair & req[r].half[s].st = H_FINAL
  ==>
  var b: Block;
  begin
    alias q: req[r] do
      b := q.block;
      assert q.decided "final slot before the decision";
      if q.yes & Changes(q.op) then
        assert Cached(s, b) "final slot after a yes without its way";
        assert way[s].data.ver = q.before[s] "line changed between the decision and the final slot";
        way[s].data.ver := q.stamp;
        if q.op = OP_WRITE then
          way[s].data.poison := false;
        end;
        q.half[s].applied := true;
      end;
      Release(r, s);
      PairDone(r);
    end;
  end;
end;

-- EXTENT UPDATE
-- The drain set is every admitted request of the extent, which here holds
-- both blocks. The update disables atomics.

rule "APB write to the extent goes pending"
  AllSent() & !pending & updates < UPDATES
==>
begin
  pending := true;
end;

rule "extent update takes effect"
  pending & (forall r: Rid do forall s: Slice do !(Has(r, s) & Draining(r, s)) end end)
==>
begin
  pending := false;
  updates := updates + 1;
  for s: Slice do
    extent[s] := !extent[s];
  end;
end;

rule "idle"
  Quiet()
==>
begin
end;

-- INVARIANTS

invariant "at most one owner per line, and it holds the lock"
  forall s: Slice do forall b: Block do
    (forall r: Rid do
       (Has(r, s) & Owning(req[r].half[s].st) & req[r].block = b)
         -> (lock[s][b].valid & lock[s][b].owner = r) end)
    & (lock[s][b].valid -> Owning(req[lock[s][b].owner].half[s].st))
  end end;

invariant "requests of one host are served in order on a line"
  forall a: Rid do forall c: Rid do forall s: Slice do
    (a < c & HostOf(a) = HostOf(c) & Queued(a, s) & Queued(c, s)
     & req[a].block = req[c].block)
      -> PlaceOf(a, s) < PlaceOf(c, s)
  end end end;

invariant "pairs on one block are granted in the same order in both slices"
  forall a: Rid do forall c: Rid do
    (a != c & req[a].sent & req[a].pair & req[c].sent & req[c].pair
     & (forall s: Slice do Queued(a, s) & Queued(c, s) end)
     & req[a].block = req[c].block)
      -> forall s: Slice do forall t: Slice do
           (PlaceOf(a, s) < PlaceOf(c, s)) = (PlaceOf(a, t) < PlaceOf(c, t)) end end
  end end;

-- Between a yes decision and a final slot the line is locked by the half,
-- so no access sees the pair half done.
invariant "a pair changed on one line only is still locked on the other"
  forall r: Rid do
    (req[r].sent & req[r].pair & !Finished(r) & req[r].decided & req[r].yes
     & Changes(req[r].op))
      -> forall s: Slice do
           req[r].half[s].applied | req[r].half[s].st = H_DONE
           | lock[s][req[r].block].valid & lock[s][req[r].block].owner = r end
  end;

invariant "every line holds the sequential model's value outside a pair"
  forall s: Slice do forall b: Block do
    Unapplied(s, b, OP_WRITE) | Unapplied(s, b, OP_CAS) | Matches(s, b)
  end end;
