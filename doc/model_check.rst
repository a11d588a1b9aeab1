Protocol model check
====================

We model-check the slice protocol in Murphi. Each model was written ahead of
the RTL it describes. There are four models in ``model/``. The message model covers
the lock table, line states, eviction, write slots, FLUSH and poison as atomic
events. The pipeline model runs one slice cycle by cycle, from intake to D8, with
the bypasses and the spacing rule the architecture states. The back-invalidation
model covers host copies, the snoop filter and BIs, and the pair model covers
two-line atomics across both slices. Each has its own section below. The first two models check these properties:

* Ownership. At most one request owns a line, and at most one lock entry holds it.
* Data. Every value read at D7, returned by memory or written back equals the
  value of a sequential model that applies the operations in lock-grant order.
* Order. Operations on a line take effect in grant order, which keeps each
  host's issue order and serves waiters FIFO.
* Deadlock. The message model fails on any state without an enabled rule
  other than the finished run. The pipeline model fails on any state that every
  clock edge leaves unchanged.
* Quiescence. The memory image, with dirty cache lines, matches the sequential
  model once all requests are done.

A message that a state does not expect is an assertion. Examples are a fill
for a way that is not Filling, a wake for an owner that is not blocked, and a D0
issue whose lock-entry copy of the line state has gone stale.

Running
-------

``make model`` runs the four models, the back-invalidation model at two sizes
and the pair model at three.
``make -C model variants`` runs each deliberate
variant listed below and passes only if every one of them produces its
expected counterexample. Build products go to ``BUILD_DIR`` (``/tmp/lam_model``
unless set). The checker is the Debian ``rumur`` package. Its C output is
compiled with ``-O2 -mcx16`` and run with two threads. A run fails on an error, a
non-zero exit, a missing state count or a run longer than five minutes.

.. list-table:: Results of ``make model`` (two threads)
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
   * - Message
     - 1,074,426
     - 2,335,372
     - 42 s
   * - Pipeline
     - 439,865
     - 1,056,298
     - 18 s
   * - Back-invalidation (``lam_bi``)
     - 461,172
     - 1,893,440
     - 24 s
   * - Back-invalidation, two requests per host (``lam_bi-2x2``)
     - 644,599
     - 2,687,932
     - 29 s

These times are from one ``make model`` run on a shared machine with a load
average near 32 on eight cores. The whole run, with rumur and the C compiler,
took 2 min 59 s. An earlier run had given 20 s and 8 s for the message and
pipeline models.

All 16 variants of the message and pipeline models produce their expected
counterexample in ``make -C model variants``. The slowest variant (message 2)
takes 33 s. The six back-invalidation variants are listed in their own
section.

Configuration
-------------

The message and pipeline models use the smallest size at which requests collide:

* Two hosts. Host 0 sends two requests and host 1 sends one. The operation
  and line of each request are chosen freely.
* Two lines that map to one cache set of one way.
* Two lock entries.
* Two write slots, with one reserved for writebacks. At this size the
  architecture's reserve of two would leave request writes no slot.
* Up to two SLVERR responses in a run (message model only).

With two requests from each host the message model reached 38 million states
and ran past ten minutes on eight threads, so host 1 sends only one request.
Cases that need four requests are therefore not reached. Cache data is a
version number, which each write or atomic raises by one. A stale read then
shows as a wrong version.

Message model
-------------

The model contains these parts:

* intake in order, with the lock table's allocate or append and the set hold
* lock entries with FIFO waiters, freed when the owner issues its final slot
  with no waiter
* the ready FIFO with head-of-line blocking, which also holds the request
  writes (the issue stage keeps those in a write queue of their own, so the
  design may issue them in more orders than the model does)
* line states Invalid, Filling, Clean, Dirty, Accumulating, Folding and Evicting
* victim choice among unpinned, stable ways
* blocked owners on Evicting lines, woken as misses by the eviction slot
* a two-deep in-order data pipeline with issue (D0) and completion (D7) as
  separate events
* write slots ordered by reservation age, with the AW check and the read hold
* memory reads and writes that complete in any order, each able to return
  SLVERR
* the FLUSH epoch barrier, the walk and its wait set
* poison on fills, READ misses, request writes and writebacks, and containment

The operations are READ, full and partial WRITE, FETCH_ADD, posted
reduction (accumulating) and FLUSH.

The model leaves out these parts, for the reasons given:

* A second slice, the extent table, credits and tags. They do not order
  accesses to a line.
* Timing. The model allows any order of events with two limits, which stand for
  memory latency being longer than the pipeline. A write response waits until
  every slot issued before its AW has reached D7. A fill does not issue while a
  slot on its cache entry is in flight.
* Forwarding. A slot reads the line data at D7 in issue order, which stands for
  correct forwarding. The pipeline model checks forwarding.
* Reductions of more than one format. FLUSH ranges are always the whole slice.
* The victim rule for lines with a FLUSH walk writeback in flight. The model
  may choose such a line, so it reaches more orders than the design (case M4
  among them), and it does not check the wait that the rule adds.
* Starvation under the set hold. A bounded run always ends, so we check only that
  the hold adds no deadlock. With one set, the hold stalls all intake.
* ECC, host-poisoned WRITEs and byte granularity. A partial write is checked to
  merge onto the current memory version.

Pipeline model
--------------

One rule is one clock cycle. In each cycle, the arbiter may grant one request,
and memory may return the oldest outstanding read. Within a cycle the model
works in this order:

#. Shift the pipeline.
#. D1 reads the cache RAM and gets the old word when D7 writes the same cycle.
#. D2 selects its operand by cache entry from D3 to D7 (youngest first), the D8
   register or the RAM word.
#. D7 writes the RAM and checks the result.
#. D0 issues, by priority: a memory return, an eviction writeback, then the
   ready FIFO head. D0 sets the next-issue spacing of its entry.
#. Victim choice for the oldest miss. AR for misses whose line has no
   writeback in flight.
#. Intake 3 looks up tags, Intake 2 allocates or appends, and Intake 1 takes
   its lock-set snapshot.
#. The spacing counters count down. An owner is pushed into the ready FIFO only
   when its entry may issue.

Operations are READ, FETCH_ADD (integer, result after D3) and FETCH_FADD (FP,
result after D6). Spacing is one cycle after an integer, read, fill or
writeback slot and four after an FP slot. A forwarded result that is not yet
computed is an assertion.

The model leaves out these parts:

* Write slots and AXI writes. A writeback reaches memory at its D7.
* Writes, posted reductions and folds. FP adds stand for every four-cycle
  producer.
* Errors, FLUSH and the set hold. The message model covers them.
* The waiter list as a linked list. Waiters are kept in an array in the lock
  entry, so the head's next-pointer copy kept in each lock entry is not checked.

Findings
--------

Each rule below was removed in one variant, and the model found the
counterexample. We therefore keep these rules of the architecture:

* The D8 forwarding register (variant P1).
* Spacing keyed by the producer (P2).
* The Intake 2 to Intake 1 bypass (P5).
* Freeing a lock entry at the final slot (M1).
* The FLUSH walk treating Folding and Evicting lines as in-flight writebacks
  (M2, M3).
* The write-slot hold on older slots only (M4).
* The read hold on busy write slots (M5).

The cases below failed with the architecture as first written. The model holds with the rule
given, which the specification must state:

* A write with partial strobes ORs WUSER into the stored poison bit, and only a
  full-strobe write replaces it. Both the memory model and the interface
  specification must say so (M6).
* Write data is held per write slot and read in AW order. One write data FIFO
  fails both ways. If AWs may leave in slot order, an AW carries another slot's
  data (M7). If AWs follow the FIFO, a writeback retry queues behind a held slot
  and the slice hangs (M8).
* A READ return with SLVERR only records the error and returns poison. The owner
  keeps its lock and request-buffer entry and then issues a poison write as a
  second slot from the issue stage's write queue. That slot waits for a
  request write slot, and ownership passes at its write response. The return slot cannot take a
  write slot, because a return never waits (M9).
* A second SLVERR on a reissued write sets the slice's containment bit. From
  then on every line read from memory is poisoned (M10).
* A request WRITE whose write response is SLVERR is reissued once with WUSER set
  and keeps its lock until that second response. It then completes with a
  memory error, and the line reads as poisoned. Completing and releasing at the
  first response lets the next READ return old data as good (M11). This holds
  for a memory whose contents are unknown after a failed write. The interface
  specification instead requires memory to store nothing for a write that it
  answers with an error, so the old data stays the line's value. The design
  follows the specification: the WRITE completes with a memory error at its
  first response and is not reissued. The model keeps M11 to show what a
  weaker memory contract would need.
* Intake 2 must also see a lock entry that D0 frees in the same cycle, and
  allocate a new one. Otherwise it appends to the freed entry and the request
  is lost (P3). The architecture states this only for Intake 1.
* The tag lookup in Intake 3 must also see the eviction slot's D0 tag change in
  the same cycle, not only the victim choice. Otherwise the owner is recorded as
  blocked after the wake has passed, and it hangs (P4).

We also had to decide these points while writing the models:

* When a FLUSH writeback gets SLVERR and its line is still cached, the cached
  copy becomes Dirty again. It is the only good copy, and it is written back at
  eviction or by the next FLUSH. The sequential model does not poison the line.
  When the line is no longer cached, the sequential model poisons it behind the
  slots already in flight. A first version that poisoned the cached copy at the
  time of the response failed, because a READ in flight then returned
  unpoisoned data that the reference treated as poisoned. At this size no
  variant separates the two rules.
* The reference applies the poison of a fill or READ return at that slot's trace
  record, not at the time memory answers.
* A filled line may be chosen as victim, and its eviction slot may issue, while
  the fill slot is still in the pipeline, because the fill slot passes
  ownership at D0. D7 therefore writes by cache entry and must not compare the
  tag.
* The poison write of a READ miss counts as a request write for the slot
  reserve.
* Forwarding coverage by issue distance is D3 to D7 for distances 1 to 5, the D8
  register for distance 6 and the RAM for 7 and more.

These weaknesses are known and were not checked:

* The lock entry's copy of its head waiter's next pointer. When the head is popped
  and a waiter is appended in one cycle to a one-waiter list, the copy must take
  the new waiter. We found this by reasoning. The model does not contain it.
* Starvation without the set hold. It needs unbounded traffic and fairness,
  which a bounded run does not give.
* Cases that need two requests from each host, such as a READ of a line that
  was dropped after a failed FLUSH writeback.

Cases for the directed tests
----------------------------

Each case comes from a counterexample. L and M are two lines in one cache set.
When a test needs a set with a single free way, the other ways are pinned by
held locks. "Sweep" means that the grant cycle is stepped across the window
given.

.. list-table::
   :header-rows: 1
   :widths: 6 50 44

   * - Case
     - Stimulus
     - Expected
   * - M1
     - Host 0 READ to L misses. After its return slot issues and before its
       response, host 1 sends READ to L.
     - Host 1's READ completes with the same data. No request is left waiting.
   * - M2
     - Host 0 FADD.P to L (miss, line Accumulating). Host 1 FETCH_ADD to L
       starts a fold. Host 0 FLUSH is timed so that its walk finds L Folding.
     - The FLUSH completes after L's writeback response. Memory then holds
       host 0's reduction.
   * - M3
     - Host 0 FADD.P to L. Host 1 FETCH_ADD to M makes L the victim. Host 0
       FLUSH walks while L is Evicting, before its eviction slot issues.
     - The FLUSH waits for L's writeback response. Memory holds the reduction
       at the completion.
   * - M4
     - Host 0 FETCH_ADD to L. Host 1 FLUSH, and L's writeback gets SLVERR. Before
       the reissue, host 0 FETCH_ADD to M evicts L into a second write slot.
     - The older slot (the reissue) goes first, then the eviction writeback. No
       hang. Memory ends with L's value, and a READ of L returns it without
       poison. The model alone reaches this eviction, because the design
       keeps L until the reissue has answered.
   * - M5
     - Host 0 FETCH_ADD to L. Host 0 FADD.P to M evicts L. Host 1 READ to L
       is granted as the eviction slot issues.
     - The READ's AR waits for L's write response. The READ returns the
       FETCH_ADD result.
   * - M6
     - Host 1 READ to L misses and gets SLVERR. Then host 0 sends a partial
       WRITE (8 bytes) to L, which misses, and then a READ to L.
     - The READ returns poison.
   * - M7
     - Two write slots hold data for different lines (a poison write to L and
       a FLUSH writeback of M). Their AWs are sent in the order opposite to their
       data.
     - Each AW carries its own slot's data. Memory holds the correct data for L
       and M.
   * - M8
     - Host 0 FADD.P to L. Hosts 0 and 1 each FLUSH, so that a writeback of L
       follows the first writeback of L. The first gets SLVERR.
     - The reissue goes ahead of the held slot. Both FLUSHes complete, the
       first with a memory error.
   * - M9
     - A request WRITE miss to M holds the only write slot that request writes
       may take. Host 0 READ to L misses and gets SLVERR. At full size, send 64
       READ misses to a failing region with SLVERR in consecutive cycles while
       writes are in flight.
     - Every READ returns poison at once. Each poison write issues when a slot
       frees, and later requests to the line wait for it. A later READ of every
       line returns poison.
   * - M10
     - A writeback of L gets SLVERR, and so does its reissue. Then host 1
       sends READ to L. (The model shows it with a reissued request write.
       In the design only writebacks are reissued.)
     - The READ, and any later read from memory by the slice, returns poison.
   * - M11
     - WRITE miss to L gets SLVERR once. Then host 1 sends READ to L.
     - Under the interface specification the WRITE completes with a memory
       error at its first response and memory keeps the old data, which the
       READ returns without poison. The model's expectation (poison after a
       reissue) applies only to a memory with unknown contents after a failed
       write.
   * - P1
     - Host 0 FETCH_FADD.F64 to L (miss). Host 1 READ to L. Host 0 FETCH_ADD to
       M is timed so that L's eviction writeback issues 6 cycles after the last
       slot that wrote L's entry. Sweep the distance from 1 to 8 for each
       producer class against READ, FETCH_ADD and writeback consumers.
     - Memory and every response hold the value of the sequential model at each
       distance.
   * - P2
     - Host 0 FETCH_FADD.F64 to L (miss). Host 1 READ to L is granted one cycle
       later, so that it is the next owner.
     - The READ issues no earlier than 4 cycles after the fill slot and returns
       the FP result.
   * - P3
     - Host 0 READ to L misses. Host 1 READ to L is granted so that its Intake 2
       meets the return slot's D0. Sweep the grant 3 cycles either side.
     - Host 1's READ completes every time, either as a waiter or as a new owner.
   * - P4
     - Host 1 FETCH_FADD to L. Host 0 FETCH_ADD to M makes L the victim. Host 0
       READ to L is granted so that its Intake 3 meets L's eviction slot D0.
       Sweep the grant 3 cycles either side.
     - The READ becomes a miss, waits for L's writeback and returns L's value.
       It never hangs.
   * - P5
     - With L unlocked, host 1 FETCH_ADD to L and host 0 READ to L are granted in
       consecutive cycles.
     - One lock entry is allocated. The READ returns the FETCH_ADD result.

Variants
--------

The variants are built by ``make -C model variants``, which sets the model's
``VARIANT`` constant in a copy under ``BUILD_DIR``. Each variant removes one rule
to show why the rule is needed. No variant is part of the design.

.. list-table::
   :header-rows: 1

   * - Case
     - Model, variant
     - Rule removed
     - Counterexample
   * - M1
     - message 1
     - lock entry freed at the final slot
     - deadlock
   * - M2
     - message 2
     - walk writes back Folding lines
     - FLUSH completes early
   * - M3
     - message 3
     - walk waits for Evicting lines
     - FLUSH completes early
   * - M4
     - message 4
     - AW held by older slots only
     - deadlock
   * - M5
     - message 5
     - read hold on busy write slots
     - stale value
   * - M6
     - message 6
     - partial strobes OR the poison bit
     - poison lost
   * - M7
     - message 7
     - data held per write slot
     - wrong W data
   * - M8
     - message 8
     - data held per write slot
     - deadlock
   * - M9
     - message 9
     - poison write as a second slot
     - no write slot at a return
   * - M10
     - message 10
     - containment
     - poison lost
   * - M11
     - message 11
     - request write reissued with WUSER
     - poison lost
   * - P1
     - pipeline 1
     - D8 register
     - stale writeback
   * - P2
     - pipeline 2
     - FP spacing of four
     - unready result forwarded
   * - P3
     - pipeline 3
     - Intake 2 sees a D0 free
     - deadlock
   * - P4
     - pipeline 4
     - Intake 3 sees the eviction slot
     - deadlock
   * - P5
     - pipeline 5
     - Intake 1 bypass
     - two lock entries

Back-invalidation model
-----------------------

The back-invalidation model (``model/lam_bi.m``) was written ahead of that
feature's RTL. It works at message level in one slice, like the message
model, and checks the host rules and the engine's side of the protocol
together. An operation takes effect at its owner's turn, as one event.

The model contains these parts:

* Two hosts, each with a cache that holds every line as Invalid or Shared with a
  value. A host sends READ_S only for a line it does not hold and EVICT only for
  a line it holds. It drops its copy when it sends the EVICT, and it may also drop a
  copy silently at any time. Sending a request and its intake are one event.
* READ_S, EVICT, WRITE and a posted reduction. WRITE and the posted reduction
  both change the line and behave alike at this level. They stand for every
  operation that changes a line.
* A lock entry per line with an owner and FIFO waiters, a hit flag, a
  reservation flag and the holder mask.
* A snoop filter of one set and one way, so a READ_S of the second line
  recalls the first. The way is pinned while its line is locked. The
  model also contains the Recalling state, reservation at intake, and grant
  refusal when the way is pinned or Recalling.
* One recall slot. With a single way, a second recall cannot start.
* The owner's BI wait before a WRITE or posted reduction takes effect.
* For each host, a BI channel and a BI_ACK channel apart from the responses.
  Every message is delivered by a rule of its own, so every arrival order of BIs,
  BI_ACKs and READ_S responses is explored.
* BI identifiers that name the lock entry or the recall slot, with a
  generation bit.
* A timeout that may fire at any time while a BI is pending, whether or not the
  host has taken the BI. Also the unresponsive mark, which drops the host's bit
  from masks as they are read and refuses the grant to its READ_S, a host that
  stops taking and answering BIs, and a software reset of a marked host.

Line values are kept as the parity of the changes made to the line. Every
check runs in every state, so a stale copy shows at the first change it misses.

The model checks these properties:

* Copies. When a WRITE or posted reduction takes effect, no host that is not
  marked holds a copy of the line. Nor does such a host have a granted READ_S
  response in flight that it will keep.
* Tracking. Every copy that a host that is not marked holds, or will keep, is
  listed in the lock entry, in the filter way or by a pending BI.
* Data. Every kept copy, and every response that will be kept, equals the
  line's current value. A response that is used once carries the value at its
  point of effect by construction.
* BIs. Every pending BI has exactly one BI or BI_ACK in flight. A BI_ACK is
  matched at most once, and a late one is never taken as an answer. A BI_ACK
  that matches nothing must be a late one.
* Filter. At most one line holds or has reserved the way, a lock entry's hit
  names the way that holds its line, and the recall slot and the Recalling way
  agree.
* Deadlock. A state with no enabled rule fails, except the finished run.

A message that a state does not expect is an assertion. Examples are a
second BI from one source to a host while one is queued, a recall that ends for a
lock entry that is not waiting, and a lock entry freed with its way still
reserved.

Size
~~~~

Host 0 sends three requests and host 1 sends one (``lam_bi``). A second run
(``lam_bi-2x2``) has each host send two. In a run, at most one host stops
answering, a host that still answers times out at most once, and software
resets a marked host at most once. Three requests from each host ran past five
minutes with more than 8 million states, and so did three from host 0 with two
from host 1. We therefore run the two smaller sizes. The line is a scalarset,
so runs that differ only in which line is which are counted once. The
generation bits are set to 0 while no BI or BI_ACK of their source is in
flight, because they are compared only with those messages.

What it leaves out
~~~~~~~~~~~~~~~~~~

* More than one filter set or way, the pseudo-LRU choice and a choice among
  several victims.
* The second slice, extent updates and their filter walk, engine reset and the
  build option.
* Timing inside the slice. The filter RAM's single read port, the write queue
  and its bypass, and the intake stages are not modelled (architecture review
  R15). Lookup and reservation are one event at intake.
* The atomic cache, write slots, memory and their errors.
* Plain READ, which acts as a READ_S without grant, and fetching atomics and
  CAS, which change the line like WRITE.
* Lock table capacity. Each line has its own entry, so intake never waits.
* Port queues and credits. A host's BI channel holds at most one BI from each
  source.
* The timeout value. Any pending BI may time out.
* Error logging, counters and the interrupt. The mark and the dropping of late
  BI_ACKs are modelled, but their records are not.
* A READ_S for a line the host already holds, or a second READ_S while the
  host holds the line.
* Software clearing the mark while a BI_ACK of that host can still arrive.
* Cases that need three requests from one host and two from the other, or
  more.
* Starvation. The run is bounded, so only stuck states are found.

Decisions
~~~~~~~~~

The architecture does not state these points. We had to decide them to write
the model, and the specification must state them:

* A host that sends EVICT for a line uses once, and does not keep, the response of
  every READ_S of that line that it sent before the EVICT and has not yet had
  answered. This is a host rule beside the one for BIs (B5).
* A timeout guarantees nothing about the marked host's copies. The engine
  goes ahead as if the host had answered, and the host may keep and use a
  stale copy until software resets it. The model checks copies and values only
  for hosts that are not marked. For the other hosts it checks every property,
  and it checks that each BI ends exactly once.
* When a host is marked, every BI still pending for it is taken as answered
  at once, and BIs queued for it and not yet taken are dropped. A failed host
  therefore costs one timeout, not one for each BI in flight.
* While the recall slot recalls a line, every owner of that line waits, for any
  opcode. The model tests this at the owner's turn, not as a flag recorded at
  intake.
* Reservation belongs to the lock entry. A READ_S at intake reserves a way when
  its lock entry has neither a hit nor a reservation. A READ_S owner is granted
  if the entry has a hit at its turn, waits if the entry has a reservation, and
  is otherwise answered with the grant bit clear. A READ_S refused at intake can
  therefore still be granted when a later waiter has reserved a way.
* A victim whose holders are all marked, or that has no holders, is taken at
  once without a recall.
* When a lock entry is allocated, the holder mask moves from the filter way into
  the entry. It is written back, with the tag check, when the entry is freed.
* A marked host's READ_S reserves no way.
* Software clears a host's mark only after resetting the host, when no BI_ACK
  of the host can still arrive. A reset drops the host's copies and makes
  every READ_S it has outstanding a read that is used once.

Findings
~~~~~~~~

* The host rule for EVICT above is needed. Without it, a host with two READ_S
  of one line outstanding keeps the first response, evicts, and then keeps the
  second. The engine has already applied the EVICT, so the copy is listed
  nowhere (B5).
* With the mark as decided, the generation bit never decides a match. A late
  BI_ACK arrives only from a marked host, and a marked host has no pending BI.
  We checked this once by hand, with the generation comparison removed from
  ``Match``. Both sizes reached the same state counts as above and found no
  error. The bit matters only if the mark can be cleared while a late BI_ACK
  is still on its way (B7). We keep it, as the architecture states.
* When the model let software clear the mark while a BI_ACK was in flight,
  the bookkeeping check failed at once. The late BI_ACK of one recall and the
  BI of the next recall to the same host were outstanding together (B7). In the
  design the generation bit drops that BI_ACK. The model does not allow this
  case, because its channel holds one BI_ACK per source.
* No other error was found in the design as specified with the decisions
  above.

Cases for the directed tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

L and V are two lines in one filter set. Each test runs with a filter of one
set and one way, or with the other ways of the set pinned by locked lines.

.. list-table::
   :header-rows: 1
   :widths: 6 50 44

   * - Case
     - Stimulus
     - Expected
   * - B1
     - Host 0 READ_S to V is granted and V's lock entry frees. Host 0 READ_S
       to L reserves the way, and V becomes Recalling with a BI to host 0.
       Host 1 READ_S to V is taken in before the recall ends.
     - V's lock entry records a miss, and host 1 is answered with the grant
       bit clear after the recall. The way then holds L with host 0 as its
       only holder. A later WRITE to L sends a BI to host 0 only.
   * - B2
     - Host 0 holds V and stops taking BIs. Host 1 READ_S to L recalls V.
     - The recall BI times out from queueing. Host 0 is marked, logged and
       counted, and the interrupt is raised. Host 1's READ_S is granted. Later
       READ_S of host 0 are not granted.
   * - B3
     - Host 0 READ_S to V is granted, and its response is held. Host 0 READ_S to L
       recalls V. Host 0 WRITE to V is taken in while V is Recalling.
     - The WRITE waits for the end of the recall. Host 0 uses the held READ_S
       response once and does not keep it.
   * - B4
     - Host 0 READ_S to L, then WRITE to L. The WRITE's BI reaches host 0
       before the READ_S response. Repeat with a recall of L in place of the
       WRITE. Sweep the response delay.
     - The host uses the response once and keeps no copy. The WRITE takes
       effect after the BI_ACK.
   * - B5
     - Host 0 sends two READ_S to L, keeps the first response, then sends
       EVICT to L before the second response arrives.
     - The host does not keep the second response. The engine lists no
       holder of L.
   * - B6
     - Host 0 READ_S to L is granted, and L stays locked. Host 0 READ_S to V
       is taken in.
     - V's READ_S is answered with the grant bit clear, and nothing is
       recorded.
   * - B7
     - Hosts 0 and 1 hold V. A READ_S to L recalls V. Host 0 answers, but
       its BI times out before the BI_ACK arrives. Host 0 is reset and its
       mark cleared, it reads L, and a READ_S to V recalls L from host 0
       through the same recall slot. At full size, delay the BI_ACK past the
       timeout with the slot reused at once.
     - The late BI_ACK is dropped and logged. The second recall ends only on
       host 0's answer to its own BI.

Variants
~~~~~~~~

``make -C model variants`` also runs these six. Each removes one rule, and each
produced its counterexample in a run of its own make target. The search runs
on two threads, so it may stop at a different counterexample from run to run.
B4 was seen to stop either at the WRITE or at the end of a recall, with
the copy listed nowhere, and the makefile accepts both.

.. list-table::
   :header-rows: 1

   * - Case
     - Variant
     - Rule removed
     - Counterexample
   * - B1
     - bi 1
     - a Recalling line counts as a miss, mask writes check the tag
     - two lines claim the way
   * - B2
     - bi 2
     - timeout counted from queueing
     - deadlock
   * - B3
     - bi 3
     - owner waits for the recall of its line
     - copy kept across a change
   * - B4
     - bi 4
     - READ_S outstanding at a BI used once
     - copy kept across a change, or listed nowhere
   * - B5
     - bi 5
     - READ_S outstanding at an EVICT used once
     - copy listed nowhere
   * - B6
     - bi 6
     - no grant without a filter way
     - copy listed nowhere

Pair model
----------

The pair model (``model/lam_pair.m``) was written ahead of the RTL of two-line
atomics. It works at message level across both slices. Two hosts send single
requests and pairs to two blocks, and all four lines map to one cache set of one
way in each slice. Blocks and slices are scalarsets.

The model contains these parts:

* Each host's queue for each slice, in the host's order. A single is admitted
  from the head of its queue. A pair is admitted only when both halves are at
  the heads of their queues, and both enter the two intake queues in one event.
* Intake in admission order in each slice, with the lock taken or the waiter
  appended at intake. Lock entries have FIFO waiters and exist while the line
  has an owner or a waiter.
* The cache way of each slice, pinned while its line is locked. A miss takes
  the way when it is not pinned, and the writeback and fill are one event.
* Single READ and ATOMIC (which stands for every operation that changes one
  line), and READ, WRITE and CAS pairs. A READ miss reads memory and takes no
  way.
* The READ half, which reads its line at its turn and hands its lock over at
  once like a single READ. It casts no vote, and a READ pair has no decision.
* The probe of a WRITE or CAS half, which is never its final slot. On a miss
  the probe is the fill. A WRITE half votes yes, or no if its fill fails. A CAS
  half votes no on poison or a failed compare. A half that votes yes keeps its
  lock and way until its pair is decided, and a half that votes no goes on to
  its final slot at once.
* lam_pair's decision, which is yes once both halves have voted yes and no at
  the first no vote, and reaches both halves in one event. A half whose pair is
  decided before it votes is still probed, so it can take the way and fill its
  line, and then goes on to its final slot. Final slots apply only after a yes.
* The way wait of a WRITE or CAS half. Its 64 cycles are an event that may fire
  whenever the way is pinned, and the half then votes no for a retry in a probe
  that reads nothing. This applies to a half whose pair is already decided too.
* The set hold of a single miss that waits for a pinned way, which stops
  admission to the set. While it is raised, a parked half of an undecided pair
  in that slice withdraws, which counts as a no vote.
* One extent update, held before admission. It takes effect once every admitted
  request of the extent has issued its final slot, and then disables atomics,
  so later ATOMICs and CAS halves get an access error at intake.
* One intake error on either half of a pair, which counts as a no vote.
* One fill of a pair half answered with an error, which poisons the line.
* One double-bit ECC error on a line locked by a pair half, before or after its
  probe.

Line values are version numbers. Every change takes the next number, and a pair
writes one number into both lines. A sequential model applies a single at its
slot and a WRITE or CAS pair at its decision.

The model checks these properties:

* Ownership. At most one owner per line, and the owner holds the lock.
* Data. Every slot, probe and read sees the sequential model's value and
  poison. Every line holds that value, except while a pair decided yes has not
  yet issued its final slot on the line.
* Both lines or neither. A finished WRITE or CAS pair has applied both halves
  after a yes and neither otherwise, and a READ pair changes neither line. A
  pair applied on one line only is still locked on the other by its own half.
* No torn read. A READ or CAS pair returns one value from each line, and the
  two must stand at one point of the sequential order. Each read already
  equals the sequential model at its own time. At the second read the model
  also checks that no WRITE or CAS pair on the block was decided yes since the
  first read, by comparing both versions with that pair's. Singles on
  different lines commute, so the two reads then fit one point of an order that
  keeps the order of every line.
* Order. Requests of one host are served in order on a line, and two pairs on
  one block stand in the same order in both slices (lock queue, then intake).
  Both halves of a pair are checked against the same extent value.
* Deadlock. A state without an enabled rule fails, except the finished run.

A decision for a half in a state that cannot take it, a decision for a READ
pair, a final slot ahead of the decision and a release by a request that is not
owner are assertions.

Size and results
~~~~~~~~~~~~~~~~

.. list-table:: Results of ``make -C model lam_pair lam_pair-3 lam_pair-4`` (two threads)
   :header-rows: 1

   * - Run
     - Requests
     - Contents
     - States
     - Rules fired
     - Time
   * - ``lam_pair``
     - one from each host
     - every operation, ECC error, fill error, intake error, extent update
     - 98,588
     - 334,893
     - 6 s
   * - ``lam_pair-3``
     - two from host 0, one from host 1
     - every operation, no injected error, no update
     - 602,663
     - 1,878,257
     - 43 s
   * - ``lam_pair-4``
     - two from each host
     - single ATOMICs and CAS pairs that match, nothing injected
     - 1,526,980
     - 4,657,519
     - 139 s

The three runs took 3 min 41 s with rumur and the compiler, on a machine with a
load average near 7. All three find no error. Three requests with the injected
errors and the update ran past five minutes, with 4.08 million states explored
and 750,000 still queued, and so did four requests with every operation (3.65
million explored, 1.2 million queued). We therefore run the three sizes above.

What it leaves out
~~~~~~~~~~~~~~~~~~

* Lock table capacity, credits, tags, lam_pair's table size and the host port's
  checks of a pair. Intake never waits for a lock entry. A wait for a lock
  entry cannot close a cycle either, because the parked halves that hold
  entries were taken in, and so admitted, before the stalled request, and
  their partners are ahead of it in the other slice. We found this by
  reasoning.
* The ready FIFO and the data pipeline. A ready owner may issue at any time, and
  a slot takes effect at issue.
* Victim choice among several ways and sets, Evicting and Filling states, write
  slots and memory errors other than a pair half's fill. Intake's lookups of a
  set never keep a miss from a free way, so a half's set hold (case R23 of
  the design review) is not modelled. The message model
  covers them. With one way per slice, two pairs on different blocks never
  hold ways in one slice at once.
* Real-time order. Every request is sent before the first is admitted, so no
  response comes before a later request is accepted.
* Starvation and livelock. A failed pair is not sent again, and the run is
  bounded.
* Singles at three requests with injected errors and the update, and READ and
  WRITE pairs at four requests.
* Single-bit ECC errors and their corrected writeback (architecture review
  R20). Only the double-bit case is modelled.
* The write mask. A WRITE pair stands for a full mask, so its final slot clears
  the line's poison.
* The response fields. A pair's status, data, ``match`` and ``applied`` are not
  recorded, and neither are the trace records and the pair entries.

Decisions
~~~~~~~~~

The specification leaves these points open. We had to decide them to write the
model:

* The decision reaches both slices in the same event. lam_pair drops the vote
  of a half whose pair it has already decided.
* A withdrawal and the partner's yes vote never meet in one event. The
  specification does not say which of the two wins when they reach lam_pair in
  one cycle.
* A double-bit ECC error between a WRITE half's probe and its final slot after
  a yes is overwritten by the full-mask write. For a CAS half the line stays
  poisoned.
* The way wait may end while any owner pins the way, not only a parked half.
* An intake error on one half only is kept, although the specification gives
  both halves the same decode and access status, so the port cannot produce it.
  It stands for any no vote that ends a half before its lock.

Findings
~~~~~~~~

* The revised protocol passes at the three sizes. No property fails and no
  state deadlocks.
* The pair order of the specification keeps each slice's order of ``TR_OP``
  records, with each pair as one step. That order need not exist. Two WRITE
  pairs on blocks 0 and 1 are admitted in that order. Block 0's pair takes the
  way in both slices. Block 1's half in slice 1 gives up its way wait and issues
  its final slot before block 0's final slot in slice 1, while in slice 0 block
  0's final slot issues first. The two records are then in opposite orders in
  the two slices. The lines differ, so an order that keeps each line's records
  exists, and that is what the model checks. We found this with a scratch copy
  of the model that flags opposite orders (1,027 states). A trace checker must
  merge by line.
* The rules that the counterexamples of the architecture review called for
  are still needed. Each was removed in turn in a scratch copy of the model
  and run once by hand at the size given, and each counterexample of the
  earlier protocol was found again. Q6 shows that the torn-read check fails
  when a READ pair is not admitted in one event. The copies are not part of
  the repository, and ``make`` does not run them. Q1 to Q4 ran on two threads,
  so their state counts vary from run to run, and Q6 and the pair order copy
  ran on one.

.. list-table::
   :header-rows: 1

   * - Case
     - Copy and run
     - Rule removed
     - Counterexample
   * - Q1
     - ``lam_pair``
     - a pair half's way wait ends in a retry vote (review R16)
     - deadlock after 36,829 states. Two WRITE pairs on blocks 0 and 1 are
       admitted. Each takes the way in one slice and parks. Each partner waits
       for the way the other pins
   * - Q2
     - ``lam_pair``
     - extent hold before admission, drain of every admitted entry (R17).
       The copy holds the intake head while the update is pending and drains
       only taken-in entries
     - deadlock after 1,739 states. A CAS pair and a READ pair on block 1 are
       admitted. Slice 1 takes in the CAS half, which probes and parks. The
       update goes pending, and its partner is held at intake in slice 0 while
       the update waits for the parked half
   * - Q3
     - ``lam_pair``
     - an intake error counts as a no vote (R18)
     - after 2,452 states a CAS pair finishes without a decision. The update
       has disabled atomics, so both halves end at intake with access errors
   * - Q4
     - ``lam_pair-4``
     - a parked half withdraws while its set is held
     - deadlock after 129,658 states. A single ATOMIC on (slice 1, block 1)
       and a single ATOMIC on (slice 0, block 0) are granted first and miss. A
       CAS pair on block 1 and a CAS pair on block 0 follow. Block 1's half
       takes the way in slice 0, block 0's half takes it in slice 1, and both
       probe and park. Each single waits for a way that a parked half pins and
       raises its set hold. Each parked half waits for its partner, which waits
       for its lock behind the other single. No pair half waits for a way, so
       the way wait's bound never fires
   * - Q6
     - ``lam_pair``
     - a READ pair is admitted in both slices in one event. The copy grants
       each READ half on its own and leaves out the pair order property
     - after 84,121 states a READ pair reads block 1's line in slice 1 before a
       WRITE pair on block 1 and the line in slice 0 after it. With the pair
       order property kept, that property fails first

Cases for the directed tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A and B are two blocks whose lines share one cache set in both slices. Each test
runs at the reduced cache size with the other ways of the set pinned by held
locks, or with a one-way set where the build allows it. Line A0 is block A's
line in slice 0.

All six cases of the earlier protocol still apply to the revised one, and none
is gone. Q5 expects the final slot's new poison rule, Q6 is sharper now that a
READ half hands its lock over at once, and Q7 is new.

.. list-table::
   :header-rows: 1
   :widths: 6 50 44

   * - Case
     - Stimulus
     - Expected
   * - Q1
     - Host 0 sends a WRITE pair to A and host 1 a WRITE pair to B, with A0 and
       B1 cached and the other lines not. Repeat with CAS pairs, and at full
       size with sixteen blocks.
     - Within 64 cycles of the way wait one or both pairs fail with the retry
       status and change nothing. No hang. A pair sent again succeeds.
   * - Q2
     - Two CAS pairs on A and B. Slice 0's intake is slowed so that one half
       lags. An APB write to the extent is issued after admission. Sweep the
       write over the admission window.
     - The APB write completes after both pairs' final slots. Pairs sent after
       it get the access error on both halves. No hang.
   * - Q3
     - A CAS pair whose halves end at intake with an access error, because an
       APB write has disabled atomics in the extent just before admission.
       Sweep the write over the admission window.
     - Both messages are answered with the same status, neither line changes,
       and the tag is freed. No half has a ``TR_PROBE`` record.
   * - Q4
     - Host 2 keeps A0 and B1 cached and locked with a stream of ATOMICs.
       Meanwhile host 0 sends an ATOMIC to B0, then a CAS pair to B, and host
       1 an ATOMIC to A1, then a CAS pair to A, so that both singles are
       granted before the pairs. Host 2 then stops.
     - Both singles raise their set holds after 64 cycles. Both pairs fail
       with the retry status and change nothing. Both singles complete. No
       hang.
   * - Q5
     - A CAS pair whose probe in one slice passes and whose line there then
       gets a double-bit ECC error while it is parked. Repeat with a WRITE pair
       of a partial mask.
     - The pair is applied in both slices. The poisoned line stays poisoned and
       Dirty and holds the new value. The CAS response has poison 1 and
       ``match`` 1.
   * - Q6
     - A READ pair to A racing WRITE and CAS pairs to A and singles to A0 and
       A1 from other hosts. Delay one half of the READ pair behind a miss in its
       slice.
     - The READ pair returns both lines from before or both from after each
       pair, and the sequential model of the testbench matches.
   * - Q7
     - A CAS pair on A whose compare fails in slice 0 while A1 is not cached
       and its lock is held by a single. Repeat with A1's way pinned for more
       than 64 cycles.
     - The A1 half is still probed after the decision and fills A1, with a
       ``TR_PROBE`` record of miss 1 (miss 0 and ``ST_RETRY`` when the way wait
       ends), and both halves are answered with ``applied`` 0. Neither line
       changes.
