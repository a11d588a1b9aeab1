Formal proofs
=============

We prove these units with SymbiYosys at reduced sizes: the lock table, the
multi-port FIFO behind its queues, the request buffer's free list, the host
ports with the slice arbiter, the write slots of the memory manager, the
snoop filter, the BI tracker, the pair entries, the park unit, the slice
arbiter's pair admission, and the request buffer's pair control, issue
stage, data pipeline, ALU and retirement for the slots of pair halves. Each unit has a harness in
``formal/`` that drives the unit's inputs freely within stated assumptions
and keeps a shadow of what the unit must do. Each property is also written as a concurrent assertion in the unit's
bound checker in ``rtl/chk/``, so every simulation checks it at the full
size. There are three exceptions. The write slots' time to B needs memory
that answers in a fixed time. The poison mark of a probe or an answer in
the data pipeline is a signal of the ECC build's own logic, and the
pipeline's write address at D7 is the slot's entry by a direct assignment.

Lock table
----------

We prove the lock table (``lam_lock``) at four entries, the size at which its
collisions are easiest to reach: all candidates of a line busy, a free and a new allocation of
one line in the same cycle, a handoff in the cycle a waiter is appended, and
grants from both handoff ports at once. The same properties
are written as concurrent assertions in ``lam_lock_chk``, which is bound into
every ``lam_lock`` instance, so every top-level test checks them at the full
size of 128 entries.

Harness
~~~~~~~

``formal/lam_lock_formal.sv`` instantiates ``lam_lock`` through its ``ROWS``
and ``WAYS`` parameters, which default to the package's 8 ways of 16 rows.
The harness presents the line's row in each way, as Intake 2 does, from its
own small row functions. Way 0 takes the line's low bits, and way w above 0
XORs in the line shifted right by w, so two lines that share a row in one way
can sit in different rows of another and the skew is exercised. Two shapes
are proved:

.. list-table::
   :header-rows: 1

   * - Task
     - Ways x rows
     - Lines
     - All candidates busy when
   * - ``skewed``
     - 2 x 2
     - 8, four per row in each way
     - both candidates of a line hold other lines, which can leave the
       other two entries free
   * - ``one_row``
     - 4 x 1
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
~~~~~~~~~~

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
   * - Placement
     - A live entry sits at a candidate of its line. An allocation takes the
       free candidate of the lowest-numbered way.
     - ``hashed_row_a``, ``alloc_lowest_free_way_a``
   * - No stall while a candidate is free
     - The intake stalls only while every candidate of the line holds another
       line.
     - ``stall_all_candidates_busy_a``
   * - Occupancy map
     - The map sent to the arbiter is the valid bits of the cycle before.
     - ``occupancy_map_a``

In simulation each waiter takes its entry's append count as a ticket, and a
grant must serve the ticket equal to the entry's served count. That one check
gives FIFO order and the handoff count together.

The proof is by induction over one step, so it holds at every depth. To make
the properties inductive, the harness also asserts how the lock table holds
the shadow state:

* Each live entry's valid bit, line, place at a candidate and successor flag.
* The head copy, the tail and the request-buffer links along each waiter list.
* The release queue, which holds each ownerless entry exactly once, at a
  position that keeps it within the cycle bound.

These are properties of the design as well, and are proved with the rest.

Assumptions
~~~~~~~~~~~

Each assumption is something the slice guarantees:

* Reset is held in the first cycle.
* Intake 2 presents the line's row in each way, which at these sizes comes
  from the harness's row functions. In simulation ``intake_rows_a`` checks
  the rows against a second form of the hash (Horner's rule with a general
  GF(16) multiply).
* A request-buffer entry is not presented while it waits in a list. The
  request buffer frees an entry only after its response, which comes after
  the request has owned its line.
* A final slot at D0 or a write response comes only for an entry whose owner
  was granted in an earlier cycle, once per owner, and the two in one cycle
  name different entries.

The last two are also written as ``assume property`` in ``lam_lock_chk``
(``fresh_waiter_m``, ``final_from_owner_m``, ``write_final_from_owner_m``), so
the simulator checks them in every top-level test.

Method
~~~~~~

The prove tasks use k-induction over one step (smtbmc with Bitwuzla), so the
properties hold at every depth. The cover tasks search to 12 cycles (smtbmc
with Yices). The cover cases are a stall with every candidate busy, a handoff at D0 in
the cycle a waiter is appended behind the successor, a release-queue handoff
with two waiters, grants on both ports, two final slots in one cycle, an
allocation into the entry freed in that cycle, an allocation of the line that
entry held, all four requests waiting on one entry, an entry without an
owner for the full three cycles, and an allocation into the last way. The
``skewed`` shape also covers a stall while an entry that is no candidate of
the line is free.

With the lock-table assertions bound, ``make test`` on the default build
(seed 1) passed all 59 tests.

We checked the harness with deliberate test faults, each one line changed in
a copy of ``lam_lock`` that is not part of the repository. Every fault that
changes behaviour fails the proof, and a bounded search finds a trace for
each of them. These runs were made on the set-associative table of release
1.0. On the skewed table the first and the last fault were made again and run
against ``prove_skewed`` only, with the results given in the table. They fail
in the induction step, and no trace from reset was searched for. The other
four were not run again.

.. list-table:: Deliberate test faults
   :header-rows: 1
   :widths: 40 30 30

   * - Fault
     - Proof
     - Test ``waiters``
   * - A free in the same cycle is not seen by the way match
     - Fails (append lost). Skewed: fails (stall with a candidate free)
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
     - Proved, no change in behaviour. Skewed: fails (lowest free way),
       since the specification now fixes the order
     - Not run

The fifth fault writes a link at the owner's request-buffer entry. It is
harmless while the request buffer holds an owner's entry, which the slice
does, but the harness lets an owner's entry be reused and so rejects it.

What is not proved
~~~~~~~~~~~~~~~~~~

* Sizes and the hash. The proof covers four entries, four request-buffer
  entries and eight lines, with the harness's row functions in place of the
  package's hash. At 128 entries and 256 request-buffer entries only the simulation
  assertions check these properties, on the traffic the tests make. With four
  request-buffer entries per host the induction step did not finish in 15
  minutes, so the proof stays at two.
* The 128-cycle bound of ``release_bound_a``. It follows from the release
  queue holding each ownerless entry once and popping every cycle, but it is
  not proved at that size.
* Owner progress. That an owner issues its final slot depends on the issue
  stage, the miss queue and memory, so waiter progress is stated in handoffs,
  not cycles. Nor is it proved that a stalled request proceeds once a
  candidate frees.
* The route's ``cached`` and ``entry`` fields, the tag unpin and the line
  lookups.
* The request buffer. Its links are a model in the harness, not ``lam_rbuf``.
* The assumptions themselves. They are not proved of ``lam_intake`` and the
  issue stage, only checked in simulation.

Holders and back-invalidation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tasks ``prove_holders`` and ``cover_holders`` run the same harness with
``LAM_BI`` set, in the ``skewed`` shape (2 ways x 2 rows). The lock table then
keeps each entry's holder mask, BI wait and recall wait, and parks a next
owner that must wait. The other four tasks run with ``LAM_BI`` clear, where
every park flag is zero, so they prove what they proved before.

With ``LAM_BI`` the harness models intake 3: the owner of an allocation is
there in the next cycle, and so is the reservation of a READ_S that found
its entry without a way or a reservation and whose host is not marked. The
reservation is then taken at once, waits for a recall or is refused. The
following inputs are free in every cycle:

* the mask of marked hosts (all eight package hosts), set and cleared at will,
* the filter lookup at intake 2 (hit, way, holders, Recalling and recall
  slot), which need not match the line,
* recall ends of any slot, and the blocked flag at intake 3,
* the tracker's ready,
* holder adds and removes at D0 for any host, within the rules below.

The shadow keeps, per entry, the class of the owner and the hosts that were
marked when it was granted. A new owner that waits at intake 3 becomes its
entry's first waiter. A parked entry is left out of the cycle bound of the
release queue, as in ``release_bound_a``, and every other property of the
table is proved in this mode as well. The rules cited below are those of
the interface specification, section Back-invalidation.

.. list-table::
   :header-rows: 1
   :widths: 20 40 20 20

   * - Property
     - Statement
     - Rule of the specification
     - Simulation assertions
   * - Changing grant
     - An owner of a class that changes the line (WRITE, fetching atomics,
       CAS, posted reductions) is made owner at intake 3, at a D0 handoff or
       from the release queue only while its entry has no holder that is not
       marked, no BI wait and no recall wait, and no host is added to the
       entry by a READ_S slot in that cycle. At a D0 handoff the host that an
       EVICT removes in that cycle does not count.
     - When BIs are sent (the operation goes ahead only
       without holders, else it waits for its BIs) and Recalls (every request
       to a line being recalled waits)
     - ``change_grant_clear_a``
   * - Changing owner
     - While such an owner holds its entry, no BI wait or recall wait is set
       and no host enters the holder mask. Only hosts that were marked at
       its grant may be in the mask.
     - When BIs are sent (after the wait the line has no holder, and a
       READ_S later in the lock order records its host again)
     - ``changing_owner_clear_a``, and ``change_without_holders_a`` in
       ``lam_slice_chk`` at the slot itself
   * - BI request
     - A BI request is made only for an entry without owner, without BI or
       recall wait, whose oldest waiter changes the line. It carries the
       entry's line and names exactly the entry's holders that are not
       marked, at least one.
     - When BIs are sent (one BI to each holder, less the marked hosts) and
       Unresponsive hosts (no new BI to a marked host)
     - ``bi_request_holders_a``, ``bi_request_parked_a``
   * - Holder added at issue
     - A host added at D0 by a granted READ_S never sits in an entry whose
       owner changes the line. In the cycle of the add no such owner of the
       entry is granted, and the changing-owner property covers every later
       cycle.
     - Lines that meet (a READ_S granted first makes the change send a BI)
     - ``change_grant_clear_a``, ``changing_owner_clear_a``
   * - Progress of a parked entry
     - A parked entry whose next owner changes the line, with holders that
       are not marked and no BI or recall wait, is taken by the tracker
       within three cycles in which the tracker is ready (ENTRIES - 1). In
       the cycle after its BIs are reported done its wait has ended, and a
       parked entry whose wait has ended goes back to the release queue
       within three cycles. The counts restart when the entry stops asking.
     - When BIs are sent (the owner sends its BIs and goes ahead once each
       has ended)
     - ``bi_ask_bound_a``, ``bi_done_ends_wait_a`` and ``wake_bound_a``
       (127 cycles at 128 entries), then ``release_bound_a`` for the
       release queue after the wake

For the induction step the harness also asserts:

* A parked entry is live, has no owner and has a waiter, and is not in the
  release queue.
* A BI wait belongs to a parked entry whose next owner changes the line and
  which has no recall wait. A recall wait belongs to a parked entry, to one
  whose new owner is at intake 3, or to one in the release queue with a
  waiter appended after its mask went back to the filter.
* An entry in the release queue after a final slot or write response is
  live, without owner and not parked. One whose mask has gone back has no
  waiter and no hit.
* The mask of each round-robin arbiter (BI requests and wakes) holds the
  requesters above its last grant, and each progress count plus the
  requesters the arbiter can still serve before that entry is at most four.
  This is what makes the progress bounds hold by induction.
* A waiting reservation has a READ_S waiting on its entry, and the
  reservation at intake 3 belongs to the new owner there or to a READ_S
  waiting on that entry.
* The entry of the owner at intake 3 is live and owned, has no waiter, is
  neither parked nor waiting for BIs, and its tail is the owner's
  request-buffer entry.

The harness assumes what the slice guarantees, and the simulator checks
each rule in every top-level test:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Assumption
     - Checked in simulation by
   * - The owner at intake 3 comes exactly in the cycle after its allocation,
       as the harness's intake 3 is built.
     - ``fresh_owner_m``, ``fresh_owner_lock_m``
   * - The owner at intake 3 has issued no final slot, write response or
       holder change, and its request-buffer entry is not presented at
       intake 2.
     - ``fresh_owner_silent_m``, ``fresh_owner_entry_m``
   * - Only a READ_S owner adds a holder and only an EVICT owner removes one,
       from its grant until its final slot.
     - ``holder_from_owner_m``
   * - A reservation is taken at once or waits, never both.
     - ``reserve_result_one_a`` in ``lam_sfilt_chk``
   * - The filter ends only a reservation that waits.
     - ``reserve_done_expected_a``
   * - The tracker reports done only for an entry with a BI wait, or one
       whose request it takes in that cycle.
     - ``bi_done_expected_a``
   * - The filter does not report a line as Recalling for a recall slot
       that ends in that cycle, since its row view clears Recalling for it.
     - Not asserted. A temporary check in a copy of the design found no
       such cycle in ``bi_recalling_line``, ``bi_recall_write_wait``,
       ``bi_random``, ``bi_recall_outcomes`` and ``bi_lock_recall_end``

The holder add is not tied to the grant check (a hit and a host not marked),
and the lookup is not tied to the line, so the harness allows more than the
slice does.

``prove_holders`` closes by induction over one step (smtbmc with Bitwuzla),
so the properties hold at every depth. ``cover_holders`` searches to 12
cycles (smtbmc with Yices) and reaches the eleven covers of ``skewed`` and
eleven of its own: a new owner at intake 3 that changes the line and waits
for live holders, one that waits for a recall, one that goes ahead while
only marked hosts are in the mask, a BI request taken by the tracker, a
changing successor held back at D0 by the READ_S granted in that cycle, a
changing owner handed over from the release queue after its BIs are done, a
changing owner handed over at D0 while an EVICT removes its host, an entry
that waits the full three ready cycles for the tracker, a wake that waits a
cycle, a mask written back early in the cycle of another entry's free, and
a request appended to an entry whose mask has gone back.

We ran deliberate test faults against ``prove_holders``, each one line
changed in a copy of ``lam_lock`` that is not part of the repository, and
for the first five also a bounded check from reset to depth 12 (cycles 0 to
11):

.. list-table:: Deliberate test faults
   :header-rows: 1
   :widths: 45 55

   * - Fault
     - Result
   * - A READ_S granted by the final slot does not hold back a changing
       successor
     - Fails (changing grant at D0). From reset: fails in cycle 3
   * - A next owner does not wait for live holders
     - Fails in the induction step (BI wait of a parked entry). From reset:
       changing grant fails in cycle 3
   * - A new owner at intake 3 does not wait for live holders
     - Fails (changing grant at intake 3). From reset: fails in cycle 2
   * - The BI request names the marked hosts too
     - Fails (BI request). From reset: fails in cycle 3
   * - A next owner does not wait for a recall
     - Fails in the induction step (recall wait of a parked entry). From
       reset: the same assertion fails in cycle 4
   * - A BI done report leaves the holder mask as it was
     - Fails in the induction step (wake after the BIs are done). From
       reset: the same assertion fails in cycle 4

With these assertions bound, these top-level tests passed on the default
build (seed 1), and no log holds an assertion failure: ``smoke``,
``random_mix``, ``reset_traffic``, ``waiters``, ``waiters_early``,
``hot_line``, ``lock_table_full``, ``plru_locked_handoff``,
``crossed_lock_holds``, ``bi_checker``, ``bi_random``, ``bi_random_early``,
``bi_random_errors``, ``target_read_s_hit``, ``target_read_s_stream``,
``bi_write_eight_holders``, ``bi_hot_line_readers``, ``bi_recalling_line``,
``bi_late_ack``, ``bi_unresponsive_host``, ``bi_reserve_behind_write``,
``bi_self``, ``bi_set_pinned``, ``bi_host_late_never``, ``bi_stray_ack``,
``bi_extent_revoke``, ``bi_reset_recall``, ``bi_recall_write_wait``,
``bi_response_order``, ``bi_evict_outstanding`` and ``bi_corner_cases``.
With the checker bound to a table without holders, ``smoke``, ``random_mix``
and ``bi_random`` passed on the ``no_bi`` build and ``smoke`` and
``random_mix`` on the ``min`` build. In the Verilator coverage build of the
default build, ``smoke`` and ``bi_random`` passed with them. A copy of the design with the first
fault above failed ``bi_random`` on ``change_grant_clear_a``,
``changing_owner_clear_a`` and ``change_without_holders_a``, which shows the
assertions are evaluated. ``bi_hot_line_readers`` passed with that fault.

The simulation assertions ``grant_needs_way_a``, ``evict_removes_host_a``,
``bi_done_clears_mask_a``, ``bi_done_ends_wait_a``, ``bi_ask_bound_a`` and
``wake_bound_a`` were each run once against a deliberate test fault in a
copy of the design, on the default build at seed 11:

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Fault
     - Test
     - First failure
   * - The grant check at D0 ignores the entry's hit
     - ``bi_set_pinned``
     - ``grant_needs_way_a``, slice 0, at 7840.5 ns
   * - An EVICT leaves its host in the mask
     - ``bi_evict_outstanding``
     - ``evict_removes_host_a``, slice 0, at 6559.5 ns
   * - A BI done report leaves the mask as it was
     - ``bi_self``
     - ``bi_done_clears_mask_a`` and ``bi_done_ends_wait_a``, slice 0, at
       6466.5 ns
   * - Entry 0 never asks to wake
     - ``bi_random``
     - ``wake_bound_a`` of entry 0, slice 0, at 6991.5 ns, well before the
       testbench's watchdog

The part of ``grant_needs_way_a`` that concerns a marked host, and
``bi_ask_bound_a``, were not run against a fault of their own.

With these assertions bound, the following tests passed on the default build
at seed 11 with no assertion failure in their logs: ``bi_self``,
``bi_write_eight_holders``, ``bi_reserve_behind_write``,
``bi_evict_outstanding``, ``bi_corner_cases``, ``bi_holder_classes``,
``bi_set_pinned``, ``bi_recalling_line``, ``bi_random``,
``target_read_s_hit``, ``target_read_s_stream``, ``target_hit_latency``,
``target_hot_line``, ``one_line_eight_hosts``, ``bi_lock_recall_end``,
``bi_lock_reserve_after_refusal``, ``bi_lock_change_behind_evict``,
``bi_lock_unpin_backlog`` and ``bi_lock_mark_cleared``. The other tests of
the suite were not run with them.

What is not proved here:

* That a reservation or a recall ends, and that the tracker reports done.
  These come from the filter and the tracker, which the harness leaves
  free, so the progress bounds start from the ask and from the done report.
* The filter side of the entry: the hit flag, way, pin, release write-back
  (at the free or earlier), the ``covered`` flag, the READ_S wait for a
  reservation and the grant check at D0. The simulation assertions
  ``grant_needs_way_a``, ``evict_removes_host_a``, ``bi_done_clears_mask_a``,
  ``free_writes_back_a`` and ``unpinned_waits_free_a`` check part of it.
* The sizes. As for the rest of the table, four entries and two
  request-buffer entries per host, in one shape.

Multi-port FIFO
---------------

``lam_lock_mfifo`` holds the lock table's release queue (two push ports), the
ready FIFO (five push ports), the issue stage's write queue and the miss
queue (four push ports each) and, with ``INIT_INDEX``, the request buffer's
free list. Its head is a register in
front of ``DEPTH`` storage places, so it holds up to ``DEPTH + 1`` entries.

``formal/lam_lock_mfifo_formal.sv`` drives every push port and the pop
freely and compares the FIFO with a queue model of the same size. A pop takes
the model's front, and then the pushes of the cycle are appended in port
order. The harness assumes what every user of the FIFO guarantees: a pop only
while the head is valid, and never more pushes than there is room for.

.. list-table::
   :header-rows: 1

   * - Task
     - Depth
     - Width
     - Push ports
     - Reset contents
   * - ``two_ports``
     - 8 (9 entries)
     - 3 bits
     - 2
     - Empty
   * - ``four_ports``
     - 8 (9 entries)
     - 3 bits
     - 4
     - Empty
   * - ``free_list``
     - 8 (9 entries)
     - 3 bits
     - 2
     - The indices 0 to 7

The proved property is that the count and, while it is valid, the head equal
the model's, so no entry is lost, duplicated or reordered. For the induction
step the harness also asserts that the storage behind the head holds the rest
of the model in order and that the write pointer is the read pointer plus the
stored count.

In simulation ``lam_lock_mfifo_chk`` keeps the same model in a ring of
``2 * DEPTH`` places and checks ``model_head_a`` and ``model_count_a`` in
every instance. A copy of the checker with a broken model failed ``smoke`` on
``model_head_a``, which shows the assertion is evaluated.

The proof covers a depth of 8 and a width of 3 bits. The queues in the design
are 128 or 256 deep and wider, which only the simulation model checks. The
FIFO moves its data without looking at it, so 3 bits are enough to tell the
nine entries apart.

Request buffer
--------------

``formal/lam_rbuf_formal.sv`` instantiates ``lam_rbuf`` with 8 entries
through its ``ENTRIES`` parameter, which defaults to the 256 of the package.
The request RAM, links and drain tracking get constant inputs, and the host of
each allocation is free. The harness keeps, per entry, whether it is
allocated, its host, whether its response has been delivered and whether a
poison-rewrite hold is placed on it. An entry is returned by whichever comes
last of its response and the release of its hold. Per host it counts the
entries taken in and not yet reported free to the host ports.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Property
     - Statement
     - Simulation assertions
   * - No entry duplicated
     - The entry offered to intake is not allocated. A push onto the free
       list returns an allocated entry that is due, and two pushes in one
       cycle name different entries.
     - ``offer_unallocated_a``, ``alloc_when_free_a``,
       ``no_double_free_a``, ``no_double_free_second_a``,
       ``two_frees_apart_a``
   * - No entry lost
     - Every entry that is due is pushed in that cycle, the free count plus
       the allocated count is always 8, and an entry is offered whenever one
       is free.
     - ``no_entry_stranded_a``, ``no_loss_a``, ``offer_while_free_a``
   * - Frees to the host ports
     - Per host, the entries taken in and not yet reported free are its
       allocated entries, and one more while the free at a release waits for
       its report. That report comes in a cycle without a delivery.
     - ``charged_exact_a``, ``release_report_alone_a``

For the induction step the harness asserts that the unit's hold and
delivered bits, its hosts of allocated entries and its waiting report match
the shadow, and that the free list holds every unallocated entry exactly
once.

The harness assumes of the slice that intake takes an entry only while one is
offered, that a response is delivered once per allocation, that a hold is
placed on an allocated entry before its response and not in the cycle of its
response, that a release comes only for a held entry, after its hold, and
that no response is delivered in the cycle after a release. The checker
states the first as ``alloc_when_free_a`` and the release rule as
``release_held_a``, and assumes the response rules as ``one_response_m`` and
``hold_before_response_m``. ``no_pick_at_release_a`` in ``lam_resp_chk``
states the last, so the simulator checks all of them.

Not proved here: the 256-entry size, the request RAM, the waiter links and the
drain tracking. The assumptions are not proved of the intake, the issue stage
and the response unit.

Host ports and slice arbiter
----------------------------

``formal/lam_hport_formal.sv`` instantiates two ``lam_hport`` and one
``lam_sarb``. Host 0's port is built with ``LAM_BI``, and its BI and BI_ACK
inputs and its BI_UNRESP bit are free. The ports and the arbiter are built
without ``LAM_PAIR``, so the pair checks, the pair marks and pair admission
are not proved here. Their bound checkers run in simulation, in the
engine's tests and in the host-port pair testbench (``make hport-pair-test``).
Pair admission by the arbiter alone is proved under Pair order at the slice
arbiter. The port takes its cap and reserve, and the arbiter its host
count, request-buffer size and reserve, as parameters whose defaults are the
package's 96, 8, eight hosts and 256 entries. The harness models each slice as
a store of the requests granted to it and not yet answered, and counts the
entries granted and not yet freed. A slice answers only a request it holds,
only while it has a response credit for the host, and one host per cycle. It
frees an entry of one host per cycle, with the entry's response or, for an
entry kept past its response, in a later cycle without one. The hosts'
requests, the responses' contents, the extent, cache-set and lock-set holds,
the slices' ready and the hosts' response ready are free.

Two shapes are proved. As in the design, a host's cap is larger than its
reserve, the caps of both hosts together exceed the request buffer, and each
port has a queue of eight requests per slice (``QUEUE_DEPTH``). Unlike the
design, one host at its cap holds the whole shared pool, so that an empty
pool is reached with two hosts.

.. list-table::
   :header-rows: 1

   * - Task
     - Cap
     - Reserve
     - Entries per slice
     - Shared pool
     - Tags
     - FLUSH
     - Slice answers
   * - ``tags``
     - 3
     - 1
     - 4
     - 2
     - 0 to 3
     - Not sent
     - By tag, a request it holds
   * - ``flush``
     - 4
     - 2
     - 6
     - 2
     - 0 to 7
     - Sent
     - Any tag, while it holds a request

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Property
     - Statement
     - Simulation assertions
   * - Cap
     - A host never holds more than its cap of a slice's entries, counted
       from grant to free, and the port's use count equals that number.
     - ``use_at_most_cap_a``, ``grant_below_cap_a``, ``slice_use_a``
   * - Reserve
     - The entries held in a slice never exceed its request buffer. The free
       shared entries plus every host's use above its reserve equal the pool.
       For a host below its reserve, the rest of its reserve is still free,
       and the port never asks the arbiter for a shared entry, so an empty
       pool does not hold it.
     - ``reserve_own_a``, and ``pool_conserved_a`` in ``lam_top_chk``
   * - Tags (``tags`` only)
     - A request leaves the ingress register only with a tag that has no
       outstanding request of the host, counted until the host takes the
       response. A slice never holds two requests of a host with one tag, and
       the host receives responses only for outstanding tags.
     - ``tag_not_reused_a``, ``deliver_outstanding_a``, ``grant_tag_free_a``
   * - Room
     - A request other than a FLUSH leaves the ingress register as soon as
       its tag is free and the queue of its own slice has room, whatever the
       other slice's queue holds.
     - ``leave_with_room_a``
   * - BI output (host 0)
     - A presented BI stays valid and unchanged until it is taken or the
       host is marked. A BI is presented only while it waits or after a
       load from a slice, so one that was taken or dropped at the mark is
       never presented again. While the host is marked the port presents
       nothing and takes nothing from the slices, and it takes a BI only
       from a slice that offers one.
     - ``bi_held_a``, ``bi_presented_until_taken_a``,
       ``bi_quiet_while_marked_a``, ``bi_take_offered_a``

For the induction step the harness asserts that the response credits, the
response buffers and the credit in flight add up to two per host and slice,
that host 0's port holds no BI before its BI channel opens after reset,
that the two queues of a slice hold the same number of requests, that each
queue's write pointer is its read pointer plus its count, and, in
``tags``, that each outstanding tag is held in exactly one place: a queue, a
slice, a response buffer or the output register.

The checker assumes the tag rule of the slices as ``answer_held_tag_m`` and
the rule that a free without a response is for a kept entry as
``free_of_kept_m``. The credit rule is checked in ``lam_top_chk``.

Not proved here:

* A full queue with tags checked. The hosts of ``tags`` use four tags, so a
  queue there never holds more than four requests. A full queue is reached
  in ``flush``, whose hosts use eight tags (``cover_flush``).
* The FLUSH tag rule. A FLUSH holds one tag for its two halves, and the
  ``tags`` shape sends none, so ``tag_count_a`` in simulation is the only
  check of it. The ``flush`` shape proves the cap and the reserve with FLUSH
  traffic.
* That a response carries the tag of the request it answers. The slice model
  answers by tag, which is what ``answer_held_tag_m`` checks in simulation.
* Progress of the arbiter, and the extent, cache-set and lock-set holds,
  which are left free.
* The rest of the BI and BI_ACK channels. The turns between the two
  slices' BIs and the steering of a BI_ACK to its slice are checked only in
  simulation, and only host 0's port has ``LAM_BI``.
* That the request buffer has a free entry for a host below its reserve.
  The request-buffer proof shows that its reported frees match each host's
  entries, and this proof that the ports count an entry until its free is
  reported, but the step between them (a grant reaches Intake 1 later) is
  checked only in simulation, by ``reserve_room_a`` and
  ``intake_open_below_reserve_a`` in ``lam_top_chk``.

Write slots of the memory manager
---------------------------------

``formal/lam_mreq_wr_formal.sv`` instantiates ``lam_mreq_wr`` with four
slots, two of them reserved for writebacks, through its ``SLOTS`` and
``RESERVED`` parameters, which default to the package's 34 and 2. Slot
numbers are zero-extended into the AXI ID. Reservations name one of two lines
of slice 0, so that slots of one line meet often.

The harness keeps a model of each slot: busy from its reservation until the
cycle after its final B, whether it is a writeback, its line, the posting
hosts given with it, which busy slots were reserved before it, its data, and
where its write is (pick register, AW register, waiting for W, waiting for B,
B register). The AWs that owe their W are kept in order. A writeback whose
first B is an error keeps its slot and goes out once more with full strobes
and poison.

The harness assumes of the cache that a write holding its line's lock (a
request write, which includes a poison rewrite) is reserved only while
``can_req`` is high and any other write (a writeback) only while ``can_wb`` is
high, that a write that is not a writeback holds its lock, and that the data
of a busy slot comes once, after its reservation. It assumes of the read side
that a slot is released only while it waits for reads, with at most two reads
counted against a new write. Memory answers each W with one B, in any order
across IDs and at any time, and AWREADY and WREADY are free. Memory sends no B
for an ID that does not wait, so the dropping of such a B is checked only in
simulation (``b_stray_dropped_a`` and ``b_stray_not_to_flush_a``, which the
``flush_stray_b`` test reaches).

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Property
     - Statement
     - Simulation assertions
   * - AW in reservation order
     - An AW goes out only for a busy slot with its data, for its own line,
       and only while no slot of the same line reserved before it is busy.
     - ``aw_reservation_order_a``, ``aw_no_write_in_flight_a``
   * - W data of its AW
     - Every W beat follows its AW, in AW order, and carries the data,
       strobes and poison written for that slot. The beat of a reissue has
       full strobes and poison.
     - ``w_data_of_aw_a``, ``w_after_aw_a``
   * - Reserved slots
     - Request writes never hold more than two of the four slots, so a
       writeback finds a slot while fewer than two writebacks are busy, that
       is, while one of the two reserved slots is free.
       ``can_wb`` and ``can_req`` follow the busy count, and the offered slot
       is free.
     - ``wr_request_share_a``, ``wr_writeback_not_refused_a``,
       ``wr_can_wb_a``, ``wr_can_req_a``, ``wr_slot_offered_free_a``
   * - No slot lost or duplicated
     - A reservation takes a free slot, the unit's busy slots are the model's,
       a slot is freed once, by the B of its last attempt, and the done record
       carries its writeback flag and outcome.
     - ``write_slots_match_a``
   * - Hosts of a failed attempt
     - Every attempt answered with an error, the reissue's too, is reported
       to the FLUSH unit with the posting hosts given at the slot's
       reservation.
     - ``fail_hosts_of_slot_a``
   * - B within a bound
     - With memory answering, a slot with its data and no busy slot of its
       line reserved before it takes its B within 9 cycles, and again after
       a reissue. A B taken for a waiting slot is acted on in the next
       cycle.
     - ``b_acted_on_a``

The harness has two more tasks. ``bound`` is a bounded check of the last row
to 28 cycles from reset, with memory always ready, each B two cycles after
its W, the data in the cycle after the reservation, and no reads. Only the
completion bound is asserted there, since ``prove`` covers the rest at every
depth. ``cover`` reaches, within 16 cycles, all four slots busy, both
reserved slots held by writebacks, the AW and the W of a reissue, an AW while
an earlier W is owed, a done with an error, a failed attempt reported with
posting hosts, and a reservation behind a busy slot of the same line. The
cover and bounded tasks keep only the low byte of the data, strobes and
context free, which the unit only passes through. A bound of 7 cycles fails
at cycle 18, and a bound of 8 was not decided within 8 minutes, so the task
checks 9.

For the induction step the harness asserts, for every busy slot, the unit's
line, writeback flag, posting hosts, data, retry and issued bits against the
model, the predecessor and tail bits of the line's chain, that the
reservation order is a strict order, that each write is in one place at a
time, and the contents of the pick, AW and B registers and of the W queue.

The unit's layout check now requires only that the slot number fits the AXI
ID, so that four slots can be built. The default build still has equal
widths.

Not proved here:

* The read side. Reads hold a write only through the free read count and
  releases, and the order of AR against AW is checked only in simulation
  (``ar_no_write_in_flight_a``, ``aw_no_read_in_flight_a``).
* Completion beyond 28 cycles from reset, with reads waiting, or with memory
  that stalls. In simulation ``b_acted_on_a`` checks only the last step, from
  a B to its done or reissue, because the test memory has no fixed answer
  time.
* The error records, the events and containment.
* 34 slots. With 34 slots the ID width equals the slot width, and the
  simulation assertions are the only check at that size.

Snoop filter
------------

``formal/lam_sfilt_formal.sv`` instantiates ``lam_sfilt`` with two sets
through its ``SETS`` parameter, which defaults to the package's 512 (64 in
the layout build). Two is the smallest size the unit accepts. The eight ways,
the eight recall slots, the eight hosts and the line width come from the
package, and the pseudo-LRU tree is written for eight ways, so these stay at
full size. Lookups and releases name lines of slice 0 whose tags differ only
in their low four bits, which gives 16 lines a set, enough to fill a set and
force a victim.

The harness keeps a shadow of every way (valid, pinned, Recalling, the tag
of its line and its holders) and of every recall slot (busy, walk or
reservation, its set and way, the victim's tag and hosts, the word its end
writes, its lock entry, and whether the tracker has taken it and reported it
done). The release and the recall end of a cycle are applied before the
lookup at intake 2 is compared with the shadow, as the unit's row view does.
The unit's choice of victim way and recall slot, and the way a walk recall
takes, are read from inside the unit, checked against the shadow, and then
followed by it. The victim is checked against the pool the unit chooses
from: the candidates whose write queue holds at most one write, or every
candidate when none has room.

Assumptions
~~~~~~~~~~~

The range of lines only shortens the search. Every other assumption is a
rule that the slice keeps:

* Reset is held in the first cycle.
* Lookups and releases name lines of slice 0 whose tags differ only in the
  low four bits.
* A pin comes at intake 2 with a lookup that hit, names the hit way, and
  only while no entry pins that way after this cycle's release. A pin never
  comes with a reservation.
* A reservation comes at intake 2 with a lookup that neither hit nor found
  its line Recalling, and never for a line whose earlier reservation still
  waits for a recall. One lock entry a line and one reservation an entry
  give the second rule.
* A release of a pinned way names the line that way holds. A release of a
  way that no entry pins may name any line, and the unit drops it.
* The tracker reports a recall done once, and only after it has taken the
  recall.
* The extent and hosts of a walk hold while the walk is requested, and the
  request falls only after the walk is done.

Lookups in any cycle (during the walk's hold too), the holders of a
release, the tracker's ready, the unresponsive mask and the walk request are
otherwise free. The lock entry of a reservation is free as well, since no
property needs one reservation an entry. Nor is it assumed that no line of
the extent is locked during a walk.

The lock table asks for no reservation while its entry's line sits in a
Recalling way, so the slice keeps the first reservation rule. We ran
``bi_recalling_line`` and ``bi_random`` (default build, seed 1) on the
current RTL. Both passed, and neither log holds a failure of
``reserve_after_miss_m`` or of any other assertion or assumption. To see
that the rule was exercised, we ran both tests once more with a copy of the
checker, kept out of the repository, that counted events in each slice.
``bi_random`` had 9 lookups a slice that found their line Recalling and 96
and 90 reservations, and ``bi_recalling_line`` had 1 such lookup and 9
reservations a slice. No reservation came with a lookup that found its line
Recalling.

In simulation the checker states the pin, release, tracker and walk rules as
assertions on the unit's inputs (``pin_hit_way_a``, ``pin_or_reserve_a``,
``release_same_line_a``, ``recall_done_after_offer_a``,
``walk_inputs_stable_a``, ``walk_held_until_done_a``) and the reservation
rules as ``reserve_after_miss_m`` and ``reserve_line_once_m``.

Properties
~~~~~~~~~~

The first two rows are the closure properties of the filter. The harness
states each of them as one named assertion on the unit's own state, and
``lam_sfilt_chk`` has a concurrent assertion of the same name.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Property
     - Statement
     - Simulation assertions
   * - One line a way (``line_in_one_way_a``)
     - No two valid ways of a set hold the same line, Recalling ways
       included. A way's line is the tag of its stored word, the RAM with
       the queued writes on top, so a way holds one line at a time. A
       lookup's line matches one way of its row at most.
     - ``line_in_one_way_a``, ``row_line_in_one_way_a``,
       ``one_way_per_line_a``
   * - Pinned way kept (``pinned_way_kept_a``)
     - A way that a lock entry pins is never picked as victim, never
       Recalling, never taken by a walk recall and never written by a recall
       end or a reservation. A release of a pinned way writes the line the
       way holds. Unless a release ends the pin, a pinned way is still valid
       and pinned with the same line in the next cycle.
     - ``pinned_way_kept_a``, ``victim_candidate_a``,
       ``walk_recall_free_way_a``, ``retag_not_pinned_a``,
       ``reserve_write_not_pinned_a``, ``release_write_pinned_a``
   * - Lookup
     - The hit, way, holders and recall slot of a lookup are those of the
       shadow, so the row seen through the write queue, the last write and
       this cycle's release and recall end has every write made before it.
     - ``row_sees_every_write_a``, ``hit_not_recalling_a``,
       ``recalling_names_slot_a``
   * - Victim
     - A victim is in the pool, and an invalid way of the pool is taken
       before a valid one.
     - ``victim_pool_a``, ``victim_in_pool_a``, ``victim_invalid_first_a``
   * - Recalling ways and slots
     - Each busy slot names a Recalling way, no two busy slots name one way,
       and there are as many Recalling ways as busy slots. A Recalling way
       keeps its victim's line until the end.
     - ``recalling_ways_match_slots_a``, ``slot_way_recalling_a``,
       ``slots_own_ways_a``, ``slot_way_keeps_victim_a``
   * - Recall end
     - A slot ends only after the tracker's done. The end writes only the
       way its slot recorded: the reserving line, pinned with an empty mask,
       or the walk's own line less the removed hosts. A reservation's end
       names the slot's lock entry and way.
     - ``recall_end_done_slot_a``, ``recall_end_own_way_a``,
       ``walk_end_same_line_a``, ``reserve_end_of_reservation_a``
   * - Write queues
     - A way's queue never holds more than three writes, so the four places
       never overflow.
     - ``queue_no_overflow_a``
   * - Reservation
     - A reservation with a candidate takes its victim at once when the
       victim has no unmarked holder and its queue has room, and starts a
       recall when the victim has holders and a slot is free. The result
       names the victim way and the slot.
     - ``reserve_not_refused_a``, ``reserve_without_hit_a``,
       ``reserve_wait_slot_a``, ``reserve_slot_free_a``
   * - Tracker offer
     - An offered recall is of a busy slot that the tracker has neither
       taken nor reported, with the victim's line and a nonempty host mask.
     - ``recall_offer_busy_a``
   * - Walk keeps unread sets (``walk_keeps_unread_a``)
     - A set is unread from the start of a walk until a walk row of it finds
       no way of the extent that is valid, not Recalling, and either pinned
       or with a removed host. While the walk reads, the next set it will
       read is never above an unread set, other than the set whose row is in
       flight, and the walk leaves its reading state only when no set is
       unread.
     - ``walk_keeps_unread_sets_a``, ``walk_rewind_a``,
       ``walk_buffer_set_unread_a``, ``walk_done_every_set_read_a``

The checker's ``line_in_one_way_a`` looks at the sets written in the cycle
before, up to three. A way turns valid or changes its line only by a write,
so this covers every set over a run, and it keeps the check cheap at 512
sets. Its ``pinned_way_kept_a`` remembers the pinned ways that no release
ends in a cycle and checks them in the next, and checks the line a release
writes against the checker's copy of the way RAMs.

The filter testbench is run with ``make sfilt-test``, and ``make test``
runs it as ``sfilt_unit``. When the two assertions above were added it was
run as ``make -f Makefile -f dv/sfilt/sfilt.mk sfilt-test``, and it passed
(seed 1) at 512 and at 64 sets with both bound, and neither log holds an
assertion failure. A copy of the checker with both assertions inverted, run
at 64 sets for 2,000 cycles, failed each of them within the first 100
cycles. The simulator then exited with an error and ``sfilt-test`` reported
the run failed, so the target does catch a failing assertion. With both
assertions bound, ``smoke``, ``set_pressure`` and the 22 tests of the BI
list in ``dv/tests.mk``, from ``bi_checker`` to ``bi_corner_cases``, passed
on the default build with seed 1, and no log holds an assertion failure.

The testbench's walks cover three adjacent sets and one set apart, may
start while lines of the extent are locked, and are followed by a lookup of
every line of the extent. We ran it with a copy of the unit and the checker
that still had the old walk rewind (see below), kept out of the repository.
It failed at seeds 1 to 12 at both sizes, most often on a lookup that found
a removed host still recorded. The current checker with that copy of the
unit fails ``walk_keeps_unread_sets_a``. On the current RTL the testbench
passed at seeds 1 to 20 at both sizes, in about 5 s for both.

For the induction step the harness also asserts that the unit's valid,
pinned and Recalling bits, slot records, send bits and done bits equal the
shadow, that the stored word of every valid way is the shadow's tag and
holders, that the last write made is in the RAM, that the row read data is
the RAM word unless the last write changed it, and that a loaded walk buffer
holds a valid way that is neither pinned nor Recalling, with the shadow's
word. It asserts that no valid way holds the line a waiting reservation will
take, and that no two waiting reservations are for one line
(``end_line_not_held_a`` and ``end_lines_apart_a`` in simulation). It maps
the two-word way RAMs to flops, and it asserts that every tag held (in the
shadow, in a busy slot, in the write queues and in the last write) is one of
the presented lines. Without those assertions the induction step had not
finished when it was stopped after 31 minutes.

The first run of the ``prove`` task on the current RTL failed in the
induction step at the invalid-first assertion. The harness still took the
invalid way among every candidate, while the unit now chooses among the
candidates with queue room first. With the assertion stated over the pool,
the task passed. The three named properties were then added, and the task
passed again with no new induction assertion. Both runs were made on the
unit with the walk's hold at a set with a locked line of the extent.

The walk property took the place of one that stated the old rewind: a walk
row that found a locked line and loaded nothing was followed by a read of
its own set. That rewind could move the walk past a set that a row before
it had sent the walk back to, when the buffer was full, so a second line of
that set was never read. We ran a bounded check of the harness to depth 10
(smtbmc with Yices, ``INDUCTION=0``) on a copy of the unit with the old
rewind, kept out of the repository. It failed ``walk_keeps_unread_a`` at
step 6 after 33 s. On the current RTL both tasks passed. The ``prove``
task took 842 s (485 s of processor time) and the ``cover`` task 119 s
(117 s of processor time), on the shared machine.

The ``prove`` task closes by induction over one step (smtbmc with
Bitwuzla). Its base case checks the cycle after reset, and the step holds
from any state that meets every assertion, so the properties hold at every
depth. A run of the same task with Yices was stopped after 870 s of
processor time in its induction step, more than the whole Bitwuzla run, so
Bitwuzla stays.

The ``cover`` task (smtbmc with Yices) searches to depth 20 and reaches
every cover statement within 14 cycles: a reservation that starts a recall,
the end of a reservation's recall and of a walk's recall, a lookup of a
Recalling line, a hit in the cycle after a reservation was taken, a release
and a recall end in one cycle, two writes in one way's queue, a reservation
refused with every way pinned or Recalling, a reservation taken at once
while all eight ways of set 0 are valid, a walk row that must be read
again while the walk holds a lower set, the same with the walk buffer full,
a walk that is done, and a reservation in a set with a way that stays
pinned.

The two tasks took 602 s of processor time together in the run above, and
about 940 s in earlier runs, more than CI allows, so they stay in
``FORMAL_FULL_TASKS`` and run with ``make formal FULL=1``.

Not proved here:

* 512 sets. Three writes reach one way's queue in a cycle only when they are
  to three different sets, so with two sets a queue holds at most two. The
  bound of three is proved, but the case that meets it is not reached.
* The walk's end: that every line of the extent with a removed host is
  recalled, that the walk leaves a held set once the entry frees, and that
  it reports done only after its recalls end. The proof shows that the walk
  leaves its reading state only after the last read of every set found no
  line of the extent to recall or wait for. Lookups are free during the
  walk here, so a line added to a set after its read is not covered, and
  the slot wait that follows the reading state is not checked.
* That every locked line of the extent sits in a pinned way when the walk
  reads its set. A line whose reservation still waits for its recall holds
  no way yet, and the walk does not wait for it. This rests on the drain,
  which the harness does not model.
* The choice among valid candidates (the pseudo-LRU order) and the recall
  event output.
* The assumptions. They are not proved of the intake and the lock table.
  The checker states them, so the unit testbench and the top-level tests
  check them in simulation.

BI tracker
----------

``lam_bi_trk`` takes its size from four parameters, each defaulting to the
package's value, so the slice's instance is the full-size unit:

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Parameter
     - Default
     - Sizes
   * - ``LOCK_SOURCES``
     - ``LOCK_ENTRIES`` (128)
     - Lock-entry sources. A power of two of at least two, because a
       source number is ``{recall, index}`` and the lock sources fill the
       low bits of the index field.
   * - ``RECALL_SOURCES``
     - ``RECALL_SLOTS`` (8)
     - Recall sources, from one up to the lock sources.
   * - ``HOSTS``
     - ``NUM_HOSTS`` (8)
     - Host masks, host queues, the host pick and the BI and BI_ACK ports.
   * - ``TIMEOUT_W``
     - ``BI_TIMEOUT_W`` (16)
     - BI_TIMEOUT, the cycle count and the stored deadlines.

The message and error-record fields keep the package's widths. A BI_ACK
whose index names no source of a reduced unit is a stray.

``formal/lam_bi_trk_formal.sv`` instantiates the unit through these
parameters with host queues of two, as the slice does. We prove it at four
sizes:

.. list-table::
   :header-rows: 1

   * - Task
     - Lock sources
     - Recall sources
     - Hosts
     - Cycle count
   * - ``prove_small``, ``cover_small``
     - 2
     - 2
     - 2
     - 3 bits
   * - ``prove_odd``
     - 4
     - 3
     - 3
     - 4 bits
   * - ``prove_eight``
     - 8
     - 8
     - 8
     - 5 bits
   * - ``prove_wide_count``
     - 8
     - 8
     - 8
     - 16 bits

``prove_odd`` has source and host counts that are not powers of two, so
the picks and the BI_ACK decode meet indices that name nothing.
``prove_eight`` has the full host count and recall slots.
``prove_wide_count`` adds the full cycle count but leaves out the time bound
and its invariants (harness parameter ``CHECK_TIME``). With them, the
induction at that size had not finished after more than 10 minutes and was
stopped.

The harness keeps the same shadow as ``lam_bi_trk_chk``: per source whether
a use is outstanding (from its request to its done report) and its
generation, and per pair (source, host) whether it is open (from the request
until its BI_ACK, its timeout or its host's mark) and whether the port has
taken its BI. A host is marked while BI_UNRESP or the tracker's own timeout
mark shows it. For the time bound it also counts the cycles since each
request and keeps the timeout taken with it.

The harness assumes that a source asks only while no use of it is
outstanding (``ask_when_idle_m``, ``recall_when_idle_m`` in the checker)
and that only sources of the reduced unit ask. BI_ACKs (any identifier, strays and old
generations included), the ports' ready, BI_TIMEOUT and BI_UNRESP are free.
The cycle count must be longer than the sources plus two, so that a busy
source's deadline does not come round again before its pairs have ended.
Every size above meets this.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Property
     - Statement
     - Simulation assertions
   * - Pair ends once
     - The tracker's to-send and pending masks are exactly the open pairs.
       A pair ends by a matching BI_ACK, by its source's timeout or by its
       host's mark, and a timeout names only open pairs that no BI_ACK ends
       in that cycle. A timeout ends every pair of its source.
     - ``masks_are_open_pairs_a``, ``unsent_never_taken_a``,
       ``timeout_of_open_pairs_a``, ``timeout_takes_all_a``,
       ``clear_only_marked_a``
   * - Pair ends in time
     - A pair is open no longer than its timeout plus the two timeout
       stages plus one cycle for each source, and no timeout comes before
       the timeout plus the two stages.
     - ``timeout_not_early_a``. In simulation ``timeout_stage_exact_a`` and
       ``timeout_exact_a`` model the timeout stage's order and check the
       cycle, source and hosts of every timeout exactly
   * - Done once
     - A done report comes only for an outstanding use that is not busy and
       has no open pair, and it ends the use, so a second report fails. A
       use that is not busy waits for its report.
     - ``lock_done_once_a``, ``recall_done_once_a``, ``done_waits_a``,
       ``busy_within_use_a``
   * - Generation
     - A BI_ACK ends a pair only if it carries the source's current
       generation and the port has taken the BI. A BI taken by a port
       names a source of the unit and carries that generation.
     - ``ack_match_exact_a``, ``old_gen_ack_dropped_a``, ``bi_fields_a``
   * - Marked hosts
     - No BI is offered to a marked host, and a BI the port takes is of an
       open pair not yet sent. A BI_ACK in the first cycle of its host's
       mark still ends its open pair, and every BI_ACK of a host that was
       marked in the cycle before is a stray.
     - ``no_bi_to_marked_host_a``, ``bi_of_open_pair_a``,
       ``ack_match_exact_a``, ``marked_ack_stray_a``

The induction step needs these invariants, which the harness asserts as
well:

* The unit's generation bits and own marks equal the shadow's.
* A use is outstanding exactly while its source is busy, waits for its
  done report or reports it, and only one of these holds at a time. The
  to-send and pending masks do not overlap, and a source that is not busy
  has no pair.
* Each pending pair whose BI no port has taken holds it in exactly one
  place (the load stage or its host's queue), with the source's current
  generation, and no other BI is held. A queue and the load stage together
  hold no more than the queue depth.
* A host that the tracker has marked has no pair, nothing queued and
  nothing in the load stage, and a host that was marked in the cycle before
  has no open pair.
* The load stage, the timeout stage and the timeout pick's last choice name
  sources and hosts of the unit.
* A busy source's deadline minus the cycle count equals its timeout minus
  its age. While it has pairs and is neither expired nor in the timeout
  stage, its age is at most its timeout. While it is expired, the cycles it
  has waited are at most the distance the timeout pick has moved since the
  expiry, which is less than the distance from the pick's position at the
  expiry to the source. In the timeout stage its age is between its
  timeout plus two and its timeout plus one plus the source count.

The first five are also concurrent assertions in ``lam_bi_trk_chk``
(``unit_gen_a``, ``unit_own_mark_a``, ``use_state_a``, ``masks_apart_a``,
``bis_held_once_a``, ``queue_credit_a``, ``marked_host_empty_a``,
``timeout_source_known_a``). The time invariants are in the harness only.
The checker instead models the timeout stage, the uses due and the pick's
turn, and checks the cycle, source and hosts of every timeout exactly.

The prove tasks use k-induction over one step (smtbmc with Bitwuzla), so
the properties hold at every depth for these sizes, and no bounded task is
needed. The ``cover_small`` task reaches, within 9 cycles of its 12, a done
report of each kind, a matching BI_ACK, a timeout, a timeout in the cycle
of a matching BI_ACK, a BI_ACK with the old generation for an open pair
whose BI the port has taken, a pair ended by the tracker's own mark of its
host, a BI_ACK that matches in the first cycle of its host's mark, a full host queue and a timeout after the longest wait (the timeout
plus one plus the source count).

We checked the harness with deliberate test faults, each one line changed
in a copy of the unit that is not part of the repository. Every fault
failed ``prove_small`` in the induction step, and no trace from reset was
searched for.

.. list-table:: Deliberate test faults of the BI tracker
   :header-rows: 1
   :widths: 70 30

   * - Fault
     - Failing assertion
   * - A BI_ACK matches while its BI is still queued
     - ``ack_match == ack_expected``
   * - A mark does not clear the to-send mask
     - open pairs
   * - A BI picked for a host marked in that cycle enters the load stage
     - marked host holds nothing
   * - A timeout also names the host answered in that cycle
     - timeout of open pairs
   * - A source ends while BIs are still pending
     - idle source has no pair
   * - A marked host's queue still offers its BI
     - no BI to a marked host
   * - The generation does not flip on a request
     - unit generation
   * - An expired source is never marked expired
     - age within the timeout
   * - The timeout stage never fires
     - age within the timeout
   * - The deadline is one cycle late
     - deadline
   * - A BI_ACK in the first cycle of its host's mark is a stray
     - ``ack_match == ack_expected``

One more fault, a BI pushed into the queue of a host marked in that cycle,
passed. The mark empties that queue in the same cycle, so the fault changes
nothing.

The five tasks take about 75 s of processor time together, so they run in
CI. Their rows in the results table are from one run of ``make formal``
with ``FORMAL_TASKS`` set to these tasks, one at a time, at a load between
17 and 24.

The new assertions of ``lam_bi_trk_chk`` were run with ``bitrk-test``
(seeds 1 to 3) and with ``smoke`` and the BI tests of the default build
(seed 1), and all passed. The exact timeout model that later replaced the
checker's window was run with ``bitrk-test`` (seeds 1 to 3) and the BI
tests of the default build at seed 11. With a deadline taken a cycle late,
or with a timeout stage that always takes the lowest due source, it failed
``bitrk-test`` where the window and the unit testbench's old checks passed.

Not checked here:

* Lock sources above 8. An induction at the full 136 sources and 8 hosts,
  without the time invariants, did not finish within 10 minutes and was
  stopped. The full size is left to the simulation assertions.
* The time bound with 8 hosts and a 16-bit cycle count (see
  ``prove_wide_count`` above).
* Host queues deeper than two, which the slice does not use.
* A bound on the wait for a done report. ``done_waits_a`` shows that an
  ended use waits for its report and the report picks are round-robin, but
  no bound is checked.
* The line that a BI carries (``bi_fields_a`` checks it in simulation),
  ``bi_held_until_taken_a`` and ``queue_count_step_a``.
* The error records and the event counts.
* The assumptions. They are not proved of the lock table and the snoop
  filter. The checker states the first, so the unit testbench and the
  top-level tests check it in simulation.

Pair entries
------------

``formal/lam_pair_formal.sv`` instantiates ``lam_pair`` through its
``ENTRIES`` parameter, at 4 entries and at the design's 32. The harness plays
the slice arbiter and both slices. In each cycle it may take the offered
entry and present any vote and any final report from each slice, within the
assumptions below. It keeps a shadow of each use of an entry: whether the
entry is held, each half's vote, withdrawal, decision and final report, and
the pair's decision. Two yes votes decide a pair applied, and the first no
vote decides it not applied with its class. A withdrawal decides it not
applied for a retry when no vote of the same cycle decides it. For each half
that voted yes in a decided pair and has not had its decision, the harness
counts the cycles it has waited.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Property
     - Statement
     - Simulation assertions
   * - Free-entry offer
     - An entry is offered exactly when one is free, and the offer is the
       lowest free entry.
     - ``offer_any_free_a``, ``offer_lowest_a``, ``take_offered_a``
   * - Decision after the pair is decided
     - A decision names a held entry whose pair is decided, and goes to a
       half that voted yes. Applied needs two yes votes, and a decision not
       applied carries the class that decided the pair.
     - ``decision_decided_a``, ``decision_to_yes_voter_a``,
       ``applied_after_two_yes_a``, and ``decision_fields_a`` against the
       entry's own stored decision
   * - One decision per yes vote
     - No half gets a second decision, and each half that is owed one gets
       it within 4 cycles at 4 entries and within 32 at 32 entries. The
       bounds are reached at 4 entries.
     - ``decision_once_a``, ``decision_in_time_a``
   * - Free after both finals
     - The unit holds an entry exactly while the shadow does, so an entry
       frees only in the cycle after both halves have reported final.
     - ``free_after_finals_a``, ``finals_free_a``

For the induction step the harness asserts that the unit's votes, finals and
decision of each held entry match the shadow, that a decision is pending or
in the output register exactly while it is owed, and that the arbiter's mask
is empty or covers every entry from its next place upward. The cycles that a
pending decision has waited, plus its distance from that place, are at most
one less than the number of entries, which gives the bound.

The harness assumes of the slices and the arbiter that the arbiter takes only
an offered entry, and that each half votes yes or no at most once, to a held
entry and before its final report, withdraws at most once and only after a
yes vote, and reports final once, after its decision if it voted yes. A yes
vote and the final report of the same half never come in one cycle. A half
may report final without a vote, as a READ half does. ``lam_pair_chk``
asserts each of these as ``vote_live_a``, ``one_vote_a``,
``withdraw_after_yes_a``, ``yes_before_final_a``, ``final_once_a`` and
``final_after_decision_a``, so every simulation checks them.

Not proved here: that the slices keep these rules. That the arbiter takes
the entry it was offered into both halves' requests is proved under Pair
order at the slice arbiter.

Park unit
---------

``formal/lam_pair_park_formal.sv`` instantiates one slice's ``lam_pair_park``
at the design's 32 pair entries, since the unit takes its size from the
package. The harness plays the issue stage, retirement, the miss queue and
``lam_pair``. In each cycle it may issue a probe of an idle half with any
owner, vote yes or no for a probed half, send the final vote of an error
slot for a half that never probed, hand a decision to a parked half and set
any cache-set hold. Per entry it keeps whether this slice's half is idle,
probed, parked after a yes vote or due for its final slot, with the owner
of its probe and the outcome it was given: its own no vote or its decision.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Property
     - Statement
     - Simulation assertions
   * - Final slot after the decision
     - The unit sends an owner to the ready FIFO only when its half is due,
       so a half that voted yes waits for its decision. The owner is the
       one its probe recorded, and the request buffer is marked decided for
       its entry in the same cycle.
     - ``parked_waits_decision_a``, ``push_once_per_decision_a``,
       ``push_marks_decided_a``
   * - Applied only by a decision
     - The decided mark says applied only after a decision that said
       applied. After a no vote or a decision not applied it carries the
       outcome of the vote or of the decision's class.
     - ``applied_after_decision_a``
   * - Withdrawal
     - Only a parked half withdraws.
     - ``withdraw_parked_once_a``
   * - Push in time
     - A due half is pushed within 32 cycles.
     - ``push_in_time_a``

For the induction step the harness asserts that the unit's parked and
pending flags, owner table, applied flags and outcomes match the shadow,
and that the push arbiter's mask is empty or covers every entry from its
next place upward. The cycles that a due half has waited, plus its distance
from that place, are at most 31, which gives the bound.

The harness assumes that a probe issues only for an idle half with the pair
kind, that a probe votes in a later cycle and only once, that an error slot
votes no for a half that never probed, and that ``lam_pair`` sends a
decision only to a parked half. The last is proved of ``lam_pair`` above.
``park_entry_free_a``, ``probe_vote_after_probe_a``, ``final_vote_is_no_a``
and ``decision_for_parked_a`` check the others in simulation.

Pair order at the slice arbiter
-------------------------------

``formal/lam_sarb_formal.sv`` instantiates ``lam_sarb`` with ``LAM_PAIR``
set, at three hosts, six request-buffer entries with a reserve of one per
host and a 16-line cache. Every input is free: the heads with their pair
and error marks, holds, pool releases, the free pair entry and each slice's
ready. The harness numbers the pairs in admission order with a 3-bit count.
Per slice it keeps whether the Arbitrate register holds an admitted half,
with its number, host and entry, and counts the halves that the slice has
taken.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Property
     - Statement
     - Simulation assertions
   * - Halves together
     - A head with the pair mark is granted only in a pair cycle, together
       with its partner. A pair cycle admits exactly one pair, grants
       nothing else and loads both Arbitrate registers.
     - ``pair_half_not_alone_a``, ``pair_cycle_grants_pair_a``,
       ``one_pair_a``, ``pair_loads_both_a``
   * - Same order in both slices
     - Each slice takes the admitted halves in admission order, so the two
       slices take them in the same order. A slice is at most one pair
       behind the admissions.
     - ``pair_order_a``, ``pair_one_behind_a``
   * - Halves reach the slice as halves
     - A request reaches a slice with pair set and no error mark exactly
       when it is an admitted half, and then with the host and entry of its
       admission.
     - ``pair_half_marked_a``, ``pair_half_fields_a``

The harness assumes that a head with the pair mark has the pair bit and no
error mark, and that a head with the pair bit and no pair mark has the
error mark. ``head_pair_marks_a`` and ``head_pair_bit_marked_a`` check this
of the host ports in simulation.

Intake takes each slice's requests in the order its Arbitrate register
hands them over, and the lock table appends them in that order, so two pairs
on one block reach both lines' waiter lists in the same order. These last
steps are read in the design, not proved (see the interface specification,
section Two-line operations, Pair order).

Lines of pairs not applied
--------------------------

No single unit decides whether a final slot writes its line, so the claim
that a pair not applied changes neither line rests on a chain of seven
parts, each proved on a unit of its own. The assumptions of each part are
properties that another part proves:

#. ``lam_pair`` sends a decision with applied set only after two yes votes
   (``lam_pair`` ``prove`` and ``prove_full`` above).
#. ``lam_pair_park`` marks a half applied only after a decision that said
   applied, so a no vote or a decision not applied marks it not applied
   (``lam_pair_park`` ``prove``).
#. ``lam_rbuf`` returns to the issue stage, for a request-buffer entry, a
   decided mark only after the park unit's mark since the entry's
   allocation, with that mark's applied flag and outcome
   (``lam_rbuf_pair`` ``prove``).
#. ``lam_lcache_issue`` issues a half that is not decided applied only as
   a probe, an answer or the fold ahead of a probe. A probe or an answer
   makes no change to the line's state, poison or posting hosts, except the
   fill that a probe installs, and no write to memory. The fold keeps the
   line's format and poison. A half hands its lock on only once decided
   (``lam_lcache_issue`` ``prove``).
#. ``lam_lcache_pipe`` gives the ALU a READ, or a CAS whose new value is its
   compare value, with no fold or combine, and writes back at D7 to the
   slot's own entry the line that it gave the ALU at D3. A drop slot writes
   no entry, and the slot's poison mark is exactly the poison found at D2
   (``lam_lcache_pipe`` ``prove``). The ALU is left free, with the
   assumption of the next part.
#. ``lam_alu`` hands such a line back unchanged at D3 and again at D6
   (``lam_alu`` ``prove``).
#. ``lam_lcache_retire`` sets no sticky flags, writes no memory data and
   no request rewrite for a probe or an answer, and answers an answer not
   applied, with match and flags 0 (``lam_lcache_retire`` ``prove``).

The operand that the pipeline reads at D2 is the entry's line by the
pipeline's forwarding, which these proofs do not cover. The tag unit
changes an entry's state, poison and sticky flags only through the issue
stage, the poison mark at D3, retirement and the miss queue's victim
grant, and a half's way stays pinned until its final slot, so it is never
a victim. These are read in the design. The simulation
assertions ``probe_answer_keeps_line_a`` and
``probe_answer_writes_read_line_a`` check the ALU link and the write at D7
in every test.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Task
     - Harness
     - Simulation assertions
   * - ``lam_rbuf_pair``
     - The request buffer at eight entries. Every input is free, except
       that intake allocates only an offered entry and the park unit never
       marks the entry that intake allocates in the same cycle.
     - ``lam_rbuf_pair_chk``: ``pair_control_read_a``,
       ``decided_mark_read_a``, ``decided_not_allocated_a``
   * - ``lam_lcache_issue``
     - The issue stage with its owner queues. Every input is free. It
       assumes that a selected half is a WRITE or fetching half that is not
       a poison rewrite, and that its memory return is a fill.
     - ``lam_lcache_issue_pair_chk``: ``half_head_changes_a``,
       ``half_return_is_fill_a``, ``probe_answer_form_a``,
       ``unapplied_half_keeps_line_a``, ``probe_answer_keep_state_a``,
       ``fill_probe_state_a``, ``half_fold_keeps_state_a``,
       ``half_final_after_decision_a``, ``answer_outcome_a``
   * - ``lam_lcache_pipe``
     - The data pipeline with its RAM and ECC, at 256 lines. Slots at D0 and
       the request payload are free, within the form that the issue proof
       gives probes and answers. The harness carries each probe's or
       answer's ALU operand to D7 and assumes that the ALU returns it at D6.
     - ``probe_answer_alu_control_a``, ``probe_answer_writes_read_line_a``,
       ``probe_answer_writes_own_line_a``
   * - ``lam_alu``
     - The ALU with its floating-point unit. Any control and line may come
       in, and the properties concern a READ or a CAS with equal data
       halves, without fold or combine.
     - ``probe_answer_keeps_line_a`` at D3, and
       ``probe_answer_writes_read_line_a`` through D6 to the write at D7
   * - ``lam_lcache_retire``
     - Retirement. Every input is free, within the form of probes and
       answers.
     - ``answer_keeps_flags_a``, ``probe_no_response_a``,
       ``probe_answer_no_memory_write_a``, ``answer_response_a``

The request buffer proof asserts that the unit's pair flags and marks
match the shadow. The issue, pipeline and ALU properties at D3 and those
of retirement hold in every cycle whatever the unit's state, so one step
of induction proves them. The pipeline and ALU prove the carried line with stage invariants.
The frontend turns some case statements into ROMs, whose contents the
induction step would leave free, so the pipeline, ALU and retirement
scripts map ROMs back to logic before the proof.

That a parked half issues no final slot before its decision is proved in
three parts as well: the park unit pushes it only after its decision, the
request buffer shows it decided only after the push, and the issue stage
issues a final slot only for a decided half. The ready FIFO between them
needs no proof for this, because the issue stage checks the mark of
whatever owner comes.

What is not proved here:

* The pipeline's forwarding and the tag unit's write ports, as said
  above.
* The contents of the writes that the specification allows a probe: the
  fill, an ECC correction and the poison of a double-bit error. The proofs
  allow exactly these and take them to be made as for any owner.
* A bound on the time to a decision, which depends on ``lam_pair`` and the
  other slice.

Deliberate test faults of the pair proofs
-----------------------------------------

Each fault is one line changed in a copy of the unit that is not part of the
repository. Every fault fails its prove task in the induction step. We also
ran each as a bounded check from reset with the task's own harness, and the
table gives the first failing cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Unit
     - Fault
     - Result
   * - ``lam_pair_park``
     - A yes vote also queues its owner for the final slot
     - Fails. From reset, the push before the decision fails in cycle 3
   * - ``lam_pair_park``
     - A no vote leaves the applied flag as it was
     - Fails. From reset, the applied mark without a decision fails in
       cycle 3
   * - ``lam_sarb``
     - A pair cycle needs only slice 0 to take
     - Fails. From reset, both registers loading fails in cycle 2
   * - ``lam_sarb``
     - Slice 1's Arbitrate register does not load a pair
     - Fails. From reset, the slice's pair count fails in cycle 2
   * - ``lam_rbuf``
     - An allocation leaves the entry's decided mark as it was
     - Fails. From reset, the decided mark fails in cycle 3
   * - ``lam_lcache_issue``
     - An answer updates the tag state
     - Fails. From reset, the answer's state change fails in cycle 2
   * - ``lam_lcache_issue``
     - A decided half is marked applied whatever the decision
     - Fails. From reset, the applied slot without an applied decision
       fails in cycle 2
   * - ``lam_lcache_pipe``
     - A probe's or answer's CAS takes the request's data instead of its
       compare value in both halves
     - Fails. From reset, the ALU control fails in cycle 4
   * - ``lam_alu``
     - A CAS writes its new value whatever the compare
     - Fails. From reset, the unchanged line fails in cycle 1
   * - ``lam_lcache_retire``
     - An answer updates the sticky flags
     - Fails. From reset, fails in cycle 1

The first park fault also failed ``pair_ops`` in simulation (default build,
seed 11) on ``parked_waits_decision_a`` and ``push_once_per_decision_a``,
the second ``lam_sarb`` fault failed ``pair_order`` on ``pair_one_behind_a``,
``pair_lands_a`` and ``grant_lands_a``, and the first ``lam_lcache_issue``
fault failed ``pair_ops`` on ``probe_answer_keep_state_a`` and
``answer_is_final_a``. The ``lam_rbuf`` fault failed ``pair_random`` on
``pair_control_read_a`` and ``final_after_probe_a``. It passed ``pair_ops``,
which never reuses a request-buffer entry. The first ``lam_sarb`` fault passed ``pair_order``,
``pair_random`` and ``pair_slice``, because in these tests slice 1 never
held its Arbitrate register while a pair was grantable and slice 0 could
take. Only the proof catches it.

Running
-------

``make formal`` runs every task in ``FORMAL_TASKS`` in ``build/formal/`` and
fails unless each one ends in PASS. The two tasks of ``lam_sfilt`` take
about 15 minutes of processor time together, so they run only with ``make
formal FULL=1``, which every release runs and CI does not. A prove task
passes only when the
induction succeeds, a bounded task only when no assertion fails up to its
full depth, and a cover task only when every cover statement is reached. An
undecided or timed-out task fails. Yosys reads each harness through
read_slang, which takes immediate assertions only, so the harnesses state
their properties in that form. The host-port prove tasks use Yices, which
took about half the time of Bitwuzla on the ``tags`` induction step.

.. list-table:: Results of ``make formal``
   :header-rows: 1

   * - Task
     - Size
     - Method and result
     - Wall time
     - Process time
   * - ``lam_lock`` ``prove_skewed``
     - Lock table, 2 ways x 2 rows
     - Induction, k = 1
     - 156 s
     - 26 s
   * - ``lam_lock`` ``prove_one_row``
     - Lock table, 4 ways x 1 row
     - Induction, k = 1
     - 159 s
     - 26 s
   * - ``lam_lock`` ``cover_skewed``
     - Lock table, 2 ways x 2 rows
     - Cover, 11 of 11 within 12 cycles
     - 19 s
     - 5 s
   * - ``lam_lock`` ``cover_one_row``
     - Lock table, 4 ways x 1 row
     - Cover, 10 of 10 within 12 cycles
     - 19 s
     - 5 s
   * - ``lam_lock`` ``prove_holders``
     - Lock table with holders, 2 ways x 2 rows
     - Induction, k = 1
     - 302 s
     - 54 s
   * - ``lam_lock`` ``cover_holders``
     - Lock table with holders, 2 ways x 2 rows
     - Cover, 18 of 18 within 12 cycles
     - 14 s
     - 6 s
   * - ``lam_lock_mfifo`` ``prove_two_ports``
     - FIFO, depth 8, 2 ports
     - Induction, k = 1
     - 5 s
     - 1 s
   * - ``lam_lock_mfifo`` ``prove_four_ports``
     - FIFO, depth 8, 4 ports
     - Induction, k = 1
     - 11 s
     - 2 s
   * - ``lam_lock_mfifo`` ``prove_free_list``
     - FIFO, depth 8, 2 ports, free list
     - Induction, k = 1
     - 6 s
     - 1 s
   * - ``lam_lock_mfifo`` ``cover_two_ports``
     - FIFO, depth 8, 2 ports
     - Cover, 5 of 5 within 12 cycles
     - 3 s
     - 0 s
   * - ``lam_lock_mfifo`` ``cover_four_ports``
     - FIFO, depth 8, 4 ports
     - Cover, 5 of 5 within 12 cycles
     - 3 s
     - 0 s
   * - ``lam_lock_mfifo`` ``cover_free_list``
     - FIFO, depth 8, 2 ports, free list
     - Cover, 5 of 5 within 12 cycles
     - 4 s
     - 1 s
   * - ``lam_rbuf`` ``prove``
     - Request buffer, 8 entries
     - Induction, k = 1
     - 159 s
     - 62 s
   * - ``lam_rbuf`` ``cover``
     - Request buffer, 8 entries
     - Cover, 7 of 7 within 20 cycles
     - 5 s
     - 3 s
   * - ``lam_hport`` ``prove_tags``
     - 2 host ports, cap 3, reserve 1, 4 entries, queues of 8
     - Induction, k = 1
     - 764 s
     - 452 s
   * - ``lam_hport`` ``prove_flush``
     - 2 host ports, cap 4, reserve 2, 6 entries, queues of 8
     - Induction, k = 1
     - 75 s
     - 12 s
   * - ``lam_hport`` ``cover_tags``
     - 2 host ports, cap 3, reserve 1, 4 entries, queues of 8
     - Cover, 10 of 10 within 16 cycles
     - 416 s
     - 102 s
   * - ``lam_hport`` ``cover_flush``
     - 2 host ports, cap 4, reserve 2, 6 entries, queues of 8
     - Cover, 12 of 12 within 16 cycles
     - 235 s
     - 66 s
   * - ``lam_mreq_wr`` ``prove``
     - Write slots, 4 slots, 2 reserved
     - Induction, k = 1
     - 125 s
     - 94 s
   * - ``lam_mreq_wr`` ``bound``
     - Write slots, 4 slots, 2 reserved
     - Bounded, depth 28
     - 356 s
     - 107 s
   * - ``lam_mreq_wr`` ``cover``
     - Write slots, 4 slots, 2 reserved
     - Cover, 8 of 8 within 16 cycles
     - 52 s
     - 14 s
   * - ``lam_sfilt`` ``prove``
     - Snoop filter, 2 sets x 8 ways, 8 recall slots
     - Induction, k = 1
     - 721 s
     - 699 s
   * - ``lam_sfilt`` ``cover``
     - Snoop filter, 2 sets x 8 ways, 8 recall slots
     - Cover, 11 of 11 within 14 cycles
     - 184 s
     - 171 s
   * - ``lam_bi_trk`` ``prove_small``
     - BI tracker, 2 lock and 2 recall sources, 2 hosts, 3-bit count
     - Induction, k = 1
     - 10 s
     - 2 s
   * - ``lam_bi_trk`` ``prove_odd``
     - BI tracker, 4 lock and 3 recall sources, 3 hosts, 4-bit count
     - Induction, k = 1
     - 33 s
     - 7 s
   * - ``lam_bi_trk`` ``prove_eight``
     - BI tracker, 8 lock and 8 recall sources, 8 hosts, 5-bit count
     - Induction, k = 1
     - 178 s
     - 42 s
   * - ``lam_bi_trk`` ``prove_wide_count``
     - BI tracker, 8 lock and 8 recall sources, 8 hosts, 16-bit count,
       no time bound
     - Induction, k = 1
     - 65 s
     - 19 s
   * - ``lam_bi_trk`` ``cover_small``
     - BI tracker, 2 lock and 2 recall sources, 2 hosts, 3-bit count
     - Cover, 10 of 10 within 9 cycles
     - 15 s
     - 5 s
   * - ``lam_pair`` ``prove``
     - Pair entries, 4 entries
     - Induction, k = 1
     - 0 s
     - 0 s
   * - ``lam_pair`` ``prove_full``
     - Pair entries, 32 entries
     - Induction, k = 1
     - 7 s
     - 8 s
   * - ``lam_pair`` ``cover``
     - Pair entries, 4 entries
     - Cover, 7 of 7 within 16 cycles
     - 1 s
     - 1 s
   * - ``lam_pair_park`` ``prove``
     - Park unit, 32 entries
     - Induction, k = 1
     - 9 s
     - 7 s
   * - ``lam_pair_park`` ``cover``
     - Park unit, 32 entries
     - Cover, 7 of 7 within 12 cycles
     - 4 s
     - 3 s
   * - ``lam_sarb`` ``prove``
     - Slice arbiter with pairs, 3 hosts, 6 entries
     - Induction, k = 1
     - 3 s
     - 2 s
   * - ``lam_sarb`` ``cover``
     - Slice arbiter with pairs, 3 hosts, 6 entries
     - Cover, 5 of 5 within 12 cycles
     - 4 s
     - 4 s
   * - ``lam_lcache_issue`` ``prove``
     - Issue stage with owner queues
     - Induction, k = 1
     - 0 s
     - 0 s
   * - ``lam_lcache_issue`` ``cover``
     - Issue stage with owner queues
     - Cover, 6 of 6 within 8 cycles
     - 1 s
     - 1 s
   * - ``lam_lcache_pipe`` ``prove``
     - Data pipeline, 256 lines
     - Induction, k = 1
     - 5 s
     - 4 s
   * - ``lam_lcache_pipe`` ``cover``
     - Data pipeline, 256 lines
     - Cover, 4 of 4 within 9 cycles
     - 43 s
     - 43 s
   * - ``lam_alu`` ``prove``
     - ALU
     - Induction, k = 1
     - 39 s
     - 42 s
   * - ``lam_alu`` ``cover``
     - ALU
     - Cover, 3 of 3 within 6 cycles
     - 22 s
     - 23 s
   * - ``lam_lcache_retire`` ``prove``
     - Retirement
     - Induction, k = 1
     - 0 s
     - 0 s
   * - ``lam_lcache_retire`` ``cover``
     - Retirement
     - Cover, 2 of 2 within 2 cycles
     - 0 s
     - 0 s
   * - ``lam_rbuf_pair`` ``prove``
     - Request buffer pair control, 8 entries
     - Induction, k = 1
     - 1 s
     - 0 s
   * - ``lam_rbuf_pair`` ``cover``
     - Request buffer pair control, 8 entries
     - Cover, 3 of 3 within 8 cycles
     - 1 s
     - 0 s

The times are from one run of ``make formal`` on the shared 8-core machine
while other jobs kept its load between 15 and 45, so the wall times are
several times what an idle machine gives. The whole run took 21 minutes of
wall time and 7.9 minutes of processor time, one task at a time. The two
rows of ``lam_rbuf`` are from a later run of those tasks alone, two at a time,
after the host ports began to count an entry until its free. The four rows of
``lam_lock`` are from runs of those tasks alone with sby, two at a time beside
simulations on a machine at a load near 30, after the lock table became
skewed-associative. The four rows of ``lam_hport`` are from a run of those
tasks alone, two at a time at a similar load, after the port queues were
deepened from two to eight and before the route copy took the lock rows. The
three rows of ``lam_mreq_wr`` are from a later run of those tasks alone, one
at a time with the commands of ``make formal``, after the write slots began to
carry their posting hosts. The two rows of ``lam_sfilt`` are from a run of
its two tasks side by side with sby and the same scripts, beside simulations
at a load near 20, after the filter's pseudo-LRU touch was delayed by a cycle
and the release check moved onto the row's own bits (an earlier run before
that change, at a load near 37, took 754 and 186 s of processor time). The
two ``holders`` rows of ``lam_lock`` are from one run of ``make formal`` with
those two tasks first and the four other ``lam_lock`` tasks after them, one at
a time beside simulations, at a load near 30. The five rows of ``lam_bi_trk``
are from one run of ``make formal`` with those five tasks, one at a time, at a
load between 17 and 24. Tools were Yosys 0.69, SBY 0.68, Bitwuzla 0.8.2 and
Yices 2.7.0.

After a host's mark began to act on its port's BI output, and host 0's port
in the ``lam_hport`` harness was built with ``LAM_BI``, the five
``lam_bi_trk`` tasks and the four ``lam_hport`` tasks were run again, each
with ``sby -f -d build/formal/<unit>_<task> formal/<unit>.sby <task>``, up
to two at a time beside simulations. All passed, and the cover counts in the
table are from that run. The wall times were 2, 4, 36, 29 and 3 s for
``lam_bi_trk`` in the table's order, and 541, 19, 147 and 148 s for
``lam_hport``. The times in the table are from the earlier runs.

The three rows of ``lam_pair`` are from one run of those tasks alone with the
commands of ``make formal``, one at a time, at a load near 7. The whole
``lam_pair`` unit adds about 10 s of processor time to ``make formal``.

The fourteen rows from ``lam_pair_park`` on are from runs of ``make formal``
with ``FORMAL_TASKS`` set to these tasks and ``FORMAL_JOBS=1``, at a load
near 10 (the two ``lam_rbuf_pair`` rows from a later run of their own). Together they add about 130 s of processor time to ``make
formal``, and no task takes more than 43 s. The cover statements are: for
the park unit, an applied push, a push after a compare decision, a push
after the half's own no vote, a withdrawal, a decision in the cycle of
another entry's no vote, two halves due at once and a half due for two
cycles; for the arbiter, a pair admitted while slice 1 hands over the last
pair and slice 0 a single request, each slice taking a pair while the other
lags, a pair after the turn flop and an error-marked single request
taken; for the issue stage, answers as
operation and drop slots, probes as read return and operation slots, the
fold of a half and an applied final slot; for the pipeline, an answer and a
fill probe writing at D7, a CAS at D3 and a drop slot at D7; for the ALU, a
CAS that matches, a READ of an accumulating line and a kept line at D6 while
a floating-point add enters at D3; for retirement, an answer and a fill
probe's vote; and for the request buffer, an applied mark read, a compare
outcome read and an allocation over a decided entry.

When these assertions were first bound, ``make test`` on the default build
(seed 1) passed 63 of 64 runs. The one failure, ``lock_set_full`` (now
``lock_table_full``), failed in the same way without the assertions.

We checked the new harnesses with deliberate test faults, each one line
changed in a copy of the unit that is not part of the repository. Each fault
fails its prove task in the induction step. We did not search for a trace
from reset. The two ``lam_rbuf`` faults and the reserve fault of
``lam_hport`` were run again after the host ports began to count an entry
until its free, and the others were not. The room fault of ``lam_hport`` was
run with queues of eight, and the port's two other faults were not run again
at that depth.

.. list-table:: Deliberate test faults
   :header-rows: 1
   :widths: 25 50 25

   * - Unit
     - Fault
     - Task
   * - ``lam_lock_mfifo``
     - Stored pushes ignore the entry taken into the head
     - ``prove_two_ports`` fails
   * - ``lam_lock_mfifo``
     - The head is refilled from port 0 only
     - ``prove_four_ports`` fails
   * - ``lam_rbuf``
     - A response in the cycle of its release is not pushed
     - ``prove`` fails
   * - ``lam_rbuf``
     - The free at a release is reported with the host of the response
     - ``prove`` fails
   * - ``lam_hport``
     - A free at the reserve in the cycle of a grant returns no shared
       entry
     - ``prove_flush`` fails
   * - ``lam_hport``
     - The busy-tag check at the ingress register is removed
     - ``prove_tags`` fails
   * - ``lam_hport``
     - A request to one slice also waits for room in the other slice's
       queue
     - ``prove_flush`` fails
   * - ``lam_hport``
     - The port keeps presenting and loading BIs while its host is marked
       (three lines changed)
     - ``prove_flush`` fails
   * - ``lam_mreq_wr``
     - A slot may issue while an older slot of its line is busy
     - ``prove`` fails
