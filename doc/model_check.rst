Protocol model check
====================

We model-check the slice protocol in Murphi before the lock table and atomic
cache RTL is written. There are two models in ``model/``. The message model covers
the lock table, line states, eviction, write slots, FLUSH and poison as atomic
events. The pipeline model runs one slice cycle by cycle, from intake to D8, with
the bypasses and the spacing rule the architecture states. Each model checks
these properties:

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

``make model`` runs both models. ``make -C model variants`` runs each deliberate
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
     - 20 s
   * - Pipeline
     - 439,865
     - 1,056,298
     - 8 s

All 16 variants produce their expected counterexample in
``make -C model variants``. The slowest variant (message 2) takes 33 s.

Configuration
-------------

Both models use the smallest size at which requests collide:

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
       poison.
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
