Lock table proof
================

We prove the lock table (``lam_lock``) with SymbiYosys at four entries, the
size at which its collisions are easiest to reach: a full set, a free and a
new allocation of one line in the same cycle, a handoff in the cycle a waiter
is appended, and grants from both handoff ports at once. The same properties
are written as concurrent assertions in ``lam_lock_chk``, which is bound into
every ``lam_lock`` instance, so every top-level test checks them at the full
size of 128 entries.

Harness
-------

``formal/lam_lock_formal.sv`` instantiates ``lam_lock`` through its ``SETS``
and ``WAYS`` parameters, which default to the package's 16 sets of 8 ways.
Two shapes are proved:

.. list-table::
   :header-rows: 1

   * - Task
     - Sets x ways
     - Lines
     - Set full when
   * - ``two_sets``
     - 2 x 2
     - 8, four per set
     - a third line of a set arrives
   * - ``one_set``
     - 1 x 4
     - 8
     - a fifth line arrives

Two hosts send requests, each from two request-buffer entries, so up to four
requests wait at once. In each cycle the harness may present one request in
Intake 2 (any line, any kind, any request-buffer entry that is not waiting), a
final slot at D0 and a write response for entries that have an owner, and any
cache hint and line lookup. The request buffer's links are modeled for the
four entries. Nothing else is constrained. A stalled request may be withdrawn,
and an owner may finish in any cycle after its grant.

The harness keeps a shadow of each lock entry: whether it is live and owned,
its line, and its waiters oldest first. The waiter count is the number
appended minus the number served. For each request it keeps whether it waits,
on which entry, the kind it came with and how many handoffs of that entry
remain until it owns.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Property
     - Statement
     - Simulation assertions
   * - Exclusive ownership
     - At most one live entry per line. A grant goes only to an entry whose
       owner has issued its final slot, at D0 in the same cycle or earlier
       through the release queue. Two grants in one cycle name different
       entries, and an allocation takes an entry with no owner.
     - ``one_entry_per_line_a``, ``alloc_unowned_a``,
       ``issue_grant_own_final_a``, ``release_grant_unowned_a``,
       ``grants_apart_a``
   * - No append lost
     - An append goes into the live entry of its line, never into one freed
       in that cycle. An entry has a successor exactly when more waiters were
       appended than served.
     - ``append_live_entry_a``, ``waiters_counted_a``
   * - No grant duplicated
     - A grant serves a request that waits on that entry, and the request
       then stops waiting.
     - ``grant_waiter_a``
   * - FIFO order
     - A grant serves the oldest waiter of its entry, with the kind it was
       appended with.
     - ``grant_oldest_a``, ``grant_kind_a``
   * - Ownerless free
     - An entry is freed only when it has neither an owner nor a waiter.
     - ``ownerless_free_a``
   * - Progress in handoffs
     - A request appended behind k waiters owns at exactly the (k+1)th
       handoff of its entry. Here k+1 is at most 4. In the design it is
       bounded by the 256 request-buffer entries.
     - ``grant_oldest_a``
   * - Progress in cycles
     - An entry without an owner is freed or handed over within 3 cycles.
       The bound is reached.
     - ``release_bound_a``, with 128 cycles
   * - No stall while a way is free
     - The intake stalls only while every way of the set holds another line.
     - ``stall_set_full_a``

In simulation each waiter takes its entry's append count as a ticket, and a
grant must serve the ticket equal to the entry's served count. That one check
gives FIFO order and the handoff count together.

The proof is by induction over one step, so it holds at every depth. To make
the properties inductive, the harness also asserts how the lock table holds
the shadow state:

* Each live entry's valid bit, line, set and successor flag.
* The head copy, the tail and the request-buffer links along each waiter list.
* The release queue, which holds each ownerless entry exactly once, at a
  position that keeps it within the cycle bound.

These are properties of the design as well, and are proved with the rest.

Assumptions
-----------

Each assumption is something the slice guarantees:

* Reset is held in the first cycle.
* Intake 2 presents the line's lock set, which at these sizes is taken from
  the low bits of the line.
* A request-buffer entry is not presented while it waits in a list. The
  request buffer frees an entry only after its response, which comes after
  the request has owned its line.
* A final slot at D0 or a write response comes only for an entry whose owner
  was granted in an earlier cycle, once per owner, and the two in one cycle
  name different entries.

The last two are also written as ``assume property`` in ``lam_lock_chk``
(``fresh_waiter_m``, ``final_from_owner_m``, ``write_final_from_owner_m``), so
the simulator checks them in every top-level test.

Running
-------

``make formal`` runs four SymbiYosys tasks in ``build/formal/`` and fails
unless every one ends in PASS. The prove tasks use k-induction (smtbmc with
Bitwuzla). The cover tasks search to 12 cycles (smtbmc with Yices), and pass
only if every cover statement is reached. Yosys reads the harness through
read_slang, which takes immediate assertions only, so the harness states each
property in that form.

.. list-table:: Results of ``make formal``
   :header-rows: 1

   * - Task
     - Result
     - Time
   * - ``prove_two_sets``
     - Proved, unbounded (induction, k = 1)
     - 11 s
   * - ``prove_one_set``
     - Proved, unbounded (induction, k = 1)
     - 11 s
   * - ``cover_two_sets``
     - 9 of 9 cases reached, the last at cycle 8
     - 2 s
   * - ``cover_one_set``
     - 9 of 9 cases reached, the last at cycle 8
     - 2 s

Times are wall clock on 8 cores with Yosys 0.69, SBY 0.68, Bitwuzla 0.8.2 and
Yices 2.7.0. The cover cases are a stall on a full set, a handoff at D0 in the
cycle a waiter is appended behind the successor, a release-queue handoff with
two waiters, grants on both ports, two final slots in one cycle, an
allocation into the entry freed in that cycle, an allocation of the line that
entry held, all four requests waiting on one entry, and an entry without an
owner for the full three cycles.

With all assertions bound, ``make test`` on the default build (seed 1) passed
all 59 tests.

We checked the harness with deliberate test faults, each one line changed in
a copy of ``lam_lock`` that is not part of the repository. Every fault that
changes behaviour fails the proof, and a bounded search finds a trace for
each of them.

.. list-table:: Deliberate test faults
   :header-rows: 1
   :widths: 40 30 30

   * - Fault
     - Proof
     - Test ``waiters``
   * - A free in the same cycle is not seen by the way match
     - Fails (append lost)
     - Fails, ``append_live_entry_a``
   * - The successor is always taken to be the tail
     - Fails (waiter list)
     - Fails, ``waiters_counted_a``
   * - A final slot with a successor also enters the release queue
     - Fails (release queue)
     - Fails, ``final_live_entry_a``
   * - A waiter appended during a handoff is dropped
     - Fails (successor flag)
     - Fails, ``waiters_counted_a``
   * - A link is written behind a lone owner
     - Fails (waiter list)
     - Passes
   * - The free way is searched from the other end
     - Proved, no change in behaviour
     - Not run

The fifth fault writes a link at the owner's request-buffer entry. It is
harmless while the request buffer holds an owner's entry, which the slice
does, but the harness lets an owner's entry be reused and so rejects it.

What is not proved
------------------

* Sizes. The proof covers four entries, four request-buffer entries and eight
  lines. At 128 entries and 256 request-buffer entries only the simulation
  assertions check these properties, on the traffic the tests make. With four
  request-buffer entries per host the induction step did not finish in 15
  minutes, so the proof stays at two.
* The 128-cycle bound of ``release_bound_a``. It follows from the release
  queue holding each ownerless entry once and popping every cycle, but it is
  not proved at that size.
* Owner progress. That an owner issues its final slot depends on the issue
  stage, the miss queue and memory, so waiter progress is stated in handoffs,
  not cycles. Nor is it proved that a stalled request proceeds once a way
  frees.
* The route's ``cached`` and ``entry`` fields, the tag unpin and the line
  lookups.
* The request buffer. Its links are a model in the harness, not ``lam_rbuf``.
* The assumptions themselves. They are not proved of ``lam_intake`` and the
  issue stage, only checked in simulation.
