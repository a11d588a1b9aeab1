Design review
=============

The architecture plan was reviewed twice before its RTL was written. Each
review was made apart from the plan's writing, from the requirements and the
plan alone. It worked concrete cases through the plan step by step and
reported only faults it could show. The tables below keep each case, its
severity, the fix now in the design (or the reason for none) and the test or
run that checks it.

A case marked *open* in the last column has no passing test yet. The README's
known-issues list carries every such case.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A FETCH_ADD issues at t and writes the cache RAM at D7. A second
       FETCH_ADD to the line issues at t+6 and reads the RAM in the cycle of
       that write, so it gets the old word and the first add is lost.
     - High
     - Forwarding from D3 to D7 and from a D8 register of the last written
       entry covers every issue distance from 1 to 7.
     - Tests ``issue_distance`` and ``eviction_issue_distance``; the pipeline model
   * - R2
     - An FP add on a line issues at t and a READ, integer op, writeback or
       walk slot on the line issues at t+1. It sees the value before the FP
       result and may write the stale element back over it.
     - High
     - Spacing is set by the producer and checked at D0 for every slot kind:
       one cycle after a single-stage op, four after an FP add, widening or
       fold.
     - Tests ``issue_distance_fp`` and ``fp_fill_next_owner``; the pipeline model
   * - R3
     - Two requests to one line are granted in consecutive cycles. The second
       reads the lock set before the first one's append lands, overwrites the
       tail and unlinks it. On an unlocked line both allocate.
     - High
     - The allocate, append or free made in Intake 2 is bypassed by line
       address to Intake 1, and a free made by D0 in the same cycle is seen.
     - Tests ``one_line_eight_hosts`` and ``unlocked_line_back_to_back``; the lock-table proof (``make formal``)
   * - R4
     - An owner alone on its line issues its final slot. Its lock entry lived
       on until completion, so a request appended three cycles later joined an
       entry that nothing would hand over, and hung.
     - High
     - A lock entry is freed when its owner issues the final slot with no
       waiter. An entry exists only while it has an owner or a waiter.
     - Test ``one_host_spacing``; the message model; the lock-table proof (``make formal``)
   * - R5
     - A FLUSH walk passes a line that another host's READ has made Folding,
       or an in-range line chosen as victim whose writeback has not issued.
       The FLUSH completes before the reductions reach memory.
     - High
     - The walk treats Folding like Accumulating. In-range Evicting entries
       join the writebacks the FLUSH waits for.
     - Tests ``flush_racing_fold`` and ``flush_racing_eviction``; the message model
   * - R6
     - A WRITE to a dirty line that was just chosen for eviction wakes as a
       miss. The writeback and the WRITE take two write slots for one line,
       each AW held by the other's busy slot, and the slice stops.
     - High (hang)
     - Write slots are ordered by reservation. An AW is held only by an older
       busy slot to the same line.
     - Test ``write_to_victim``; the message model
   * - R7
     - Eight hosts keep eight counters of one cache set locked. A miss to a
       ninth line of the set never finds a way, and neither does an extent
       update whose drain includes it.
     - High (starvation)
     - A miss that has waited 64 cycles for a way holds its cache set. No new
       request to that set is granted until the miss has its way.
     - Test ``set_pressure`` (progress bound); the message model shows the hold adds no deadlock
   * - R8
     - Poison lived only in the cache. A READ miss with SLVERR installs
       nothing, so its waiters re-read memory and may get good data. A
       poisoned clean line is dropped at eviction. A writeback with SLVERR
       leaves stale data without poison.
     - High
     - Poison is stored in memory through WUSER. A fill with an error installs
       the line Dirty and poisoned. A READ miss with an error keeps its lock
       and writes the line back poisoned before ownership passes. A
       double-bit ECC error makes the line Dirty and poisoned. A writeback
       with an error is issued once more with poison set.
     - Tests ``fill_error``, ``read_miss_error`` and ``writeback_error``
   * - R9
     - Posted reductions over a buffer larger than the cache need an
       accumulating victim on every fill, and two writeback slots held about
       40 cycles each give 0.05 lines per cycle.
     - Medium
     - Writebacks may take any free write slot. Request writes may not take
       the last two.
     - Test ``posted_stream`` (figure printed, no requirement)
   * - R10
     - The D0 loop (oldest-first select among 256 ready entries, cache state
       read, waiter pop, successor marked ready) is about 28 gate levels
       against about 24 in 3.0 ns.
     - High (clock)
     - Owners issue from a per-slice ready FIFO. Each lock entry keeps its
       line's cache state and its head waiter's next pointer, so the handoff
       pushes the successor without a wide select.
     - Tests ``hot_line``, ``target_hot_line`` and ``target_hit_latency``; ``make synth``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - A line holds FP32 values in elements 0 to 7 and integers in 8 to 15.
       A FADD.F32.P masked to elements 0 to 7 widens the whole line, and the
       fold turns the integer -1 in element 8 into the canonical NaN.
     - High (data)
     - Each accumulating entry keeps a touched-element mask. Untouched
       elements stay as raw bits, an element is widened at its first
       contribution, and the fold returns the others unchanged and without
       flags.
     - Test ``posted_ops`` (mixed line); the ALU unit testbench
   * - S2
     - A READ miss with SLVERR writes line L back poisoned. A later partial
       WRITE miss to L sends eight strobes with WUSER low, and a memory that
       stores WUSER as sent clears the poison of 56 bad bytes.
     - High (data)
     - The memory contract states that a write with partial strobes ORs
       WUSER into the stored poison and only a full-strobe write replaces it.
     - Tests ``partial_write_poisoned`` and ``poison_rewrite_partial_write``
   * - S3
     - A writeback of L is in flight and a WRITE to L waits behind it with its
       data at the head of a write-data FIFO. A WRITE to M is sent and takes
       L's data from the FIFO. Sending AWs in FIFO order instead hangs when
       the writeback must be reissued.
     - High
     - Write data is held per write slot and read in the order AWs are sent.
       A reissue takes its beat from its own slot.
     - Tests ``writeback_error_write_queued`` and ``write_data_by_slot``
   * - S4
     - Sixty-four READ misses return SLVERR in consecutive cycles. Each needs
       a write slot for its poison write, but read returns may not wait.
     - High (data or hang)
     - The return slot records the poisoned response. The owner keeps its
       lock and queues for a second slot that waits for a write slot, and
       ownership passes at that write's response.
     - Tests ``read_errors_back_to_back`` and ``read_errors_without_write_slot``
   * - S5
     - A writeback fails, and its reissue with poison set fails too. The slot
       is freed, and the next read of the line returns the stale memory value
       as good data.
     - High (data)
     - A second failure puts the slice in containment. Every later memory
       read of that slice returns poison until reset.
     - Tests ``persistent_write_errors`` and ``writes_failing_twice``

Revisions after release 1.0
---------------------------

The revisions of the plan after release 1.0 were reviewed once more in the
same way, apart from their writing. Their cases are numbered on from the
first review, and each row is added here with the change that fixes it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R11
     - Host 2 holds V, which has a filter way w and no lock entry. A READ_S
       of A, in the same set, picks w as its victim, marks it Recalling and
       sends a BI to host 2. A READ_S of V then allocates V's lock entry and
       records a hit in w. The recall ends and A takes w. V's entry frees and
       writes its mask over A's, so a later WRITE to A sends no BI to A's
       holder, which keeps a stale copy.
     - High
     - A line found in a Recalling way counts as a filter miss, records no
       way, reserves none and waits for the recall's end. The way passes
       only to the line that reserved it. A mask write at a lock entry's
       free is kept only while the way is pinned, and a pinned way is never
       chosen as victim, so it still holds the entry's line.
     - Test ``bi_recalling_line``
   * - R12
     - Recall slot 3 sends a BI for V1 to host 6, which times out. The slot
       is reused to recall V2, also held by host 6, with the same identifier.
       Host 6's late BI_ACK for V1 ends the V2 recall, and V2 changes while
       host 6 still holds it.
     - High
     - BI identifiers carry a generation bit that flips with each use of
       the lock entry or slot. A host that times out is marked and gets no
       further BIs, and its port drops the BI it presents at the mark, so
       once the host is reset and its mark cleared no late BI_ACK of an
       earlier BI can arrive.
     - Tests ``bi_late_ack`` and ``bi_mark_presented``
   * - R13
     - Host 3 posts to line A in cache entry e. e is evicted and refilled
       with line B before A's write response returns SLVERR. The failure
       flag takes e's current hosts, so host 3's flag stays clear and its
       FLUSH over A answers ``ST_OK`` while memory holds A poisoned.
     - High
     - Each entry records its posting hosts. The set moves into the write
       slot when the writeback issues, and each failed attempt ORs the
       slot's set into a per-host flag. A FLUSH reports its host's flag as
       it completes and clears it.
     - Test ``flush_failure_refilled_entry``
   * - R14
     - Host 7 holds 2,000 lines and stops answering. Host 0 writes 96 of
       them, each owner waits a whole timeout in its lock entry, the lock
       table fills and every host stalls, once per line. With the timeout
       counted from the BI's transfer, a host that also stopped taking BIs
       would hang the slice.
     - Medium
     - The timeout counts from the BI request. The first timeout marks the
       host in BI_UNRESP: its pending BIs end, it gets no further BIs, its
       bit is left out of holder masks, its READ_S are not granted, and the
       error is logged and raised. Software clears the mark after resetting
       the host.
     - Test ``bi_unresponsive_host``
   * - R15
     - A WRITE hands its line to a waiting READ_S whose line has no filter
       way. The victim choice needs the set's tags, pins and LRU state, but
       the filter's only read port serves Intake 1. Either intake loses
       cycles that are not budgeted, or a stale row lets two lines take one
       way.
     - Medium
     - The first READ_S of a locked line reserves its way at intake from the
       row that intake has just read. Valid, pinned and Recalling bits and
       the LRU state are in flops, and filter writes go through a bypassed
       queue. The extent walk takes intake cycles, which the specification
       states.
     - Test ``bi_reserve_behind_write``

The cases B1 to B7 of the back-invalidation protocol model, with the
directed tests they call for, are in the note "Protocol model check",
section "Back-invalidation model".

Revisions after release 1.1
---------------------------

The cases below were found in the plan for two-line atomics before their
RTL was written, and each row gives the fix that the design now has (see
"Lamprey-AMO microarchitecture", section "Two-line atomics"). Case R21 was
found while the specification of that design was written, and the pair model
found the same case (Q4 in "Protocol model check", section "Pair model").
Cases R22 and R23 were found in a reading of the pair RTL before release
1.2.
The pair model holds with every fix below, and without the fixes of R16, R17
and R21 it deadlocks (cases Q1, Q2 and Q4 there). The RTL of two-line atomics
now has every fix, and each case is *closed* by the tests named in its row,
which pass at seed 11 in ``make test`` on the default build. R19's fix now
also makes a WRITE half whose fill fails vote no, so its pair changes
neither line.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R16
     - Blocks B1 to B16 share cache set S, and hot single requests keep S
       locked in both slices. A host sends CAS pairs on all sixteen. The
       line-0 halves of B1 to B8 and the line-1 halves of B9 to B16 were
       cached, so they become owners, probe, park and pin their ways. Each
       partner misses and waits for a way in the other slice's set S, which
       only the parked halves hold. Both slices hang.
     - High (hang)
     - A half whose miss has waited 64 cycles for a cache way votes no for a
       retry instead of raising a set hold. The pair fails with no change,
       and its parked partner's final slot releases its lock and way.
     - Tests ``pair_way_wait`` (the sixteen blocks) and
       ``pair_way_wait_two_blocks`` (two blocks in a set with seven ways
       locked); the pair model with a one-way set. *closed*
   * - R17
     - Pair P in extent E is admitted. P0 passes its check in slice 0, and
       P1 sits behind a request stalled at intake in slice 1. An APB write
       to E goes pending, P0 joins the drain set, the request ahead of P1 is
       held for the update, and P1 behind it can never vote. The drain waits
       for P0, and P0 for P1.
     - High (hang)
     - The pending-extent hold is applied in the arbiter before admission,
       to the pair as a whole. A slice takes its drain snapshot once no
       granted request of the extent waits to be taken in, so both halves
       of an admitted pair are drained and intake holds no admitted half.
     - Test ``pair_extent_update`` (extent writes racing pairs and single
       requests to the extent); the pair model with an extent update.
       *closed*
   * - R18
     - The first half of a FETCH_ADD pair has a misaligned element. Slice 0
       finds the error at intake and gives it an error slot, which casts no
       vote. Slice 1's half takes the lock, probes and parks for good, with
       its line locked and the tag never freed.
     - High (hang)
     - The host port checks opcode, element type, alignment and poison on
       both halves as it takes the pair and answers both messages with
       ``ST_REQUEST_ERR`` on a failure. An intake-error slot of a half casts
       a no vote with its status.
     - Tests ``pair_request_errors`` (each request error on either half and
       on both, and the decode and access errors of a pair) and
       ``pair_port_checks``. *closed*
   * - R19
     - WRITE pair. L0 misses and is written to memory by a request write,
       and L1 is cached and written at D7. L0's write response is SLVERR,
       which for a request write is answered and not retried, so L1 is new,
       L0 stale, and a later READ pair sees a torn block with no error.
     - Medium
     - WRITE halves allocate on a miss as atomics do, so a memory error
       takes the writeback path (reissue with poison, reported by a FLUSH
       that waits for it).
     - Tests ``pair_write_slverr`` (this case) and ``pair_random_errors``
       (random pairs with injected SLVERR and a READ pair checker of both
       lines). *closed*
   * - R20
     - CAS pair. L0's probe corrects a single-bit ECC error but writes
       nothing. While L0 waits parked for L1's fill, a second bit flips. The
       final slot finds the word uncorrectable, poisons it and skips its
       update, while slice 1 applies its half.
     - Low
     - The probe writes the corrected line back, and a final slot after an
       applied decision always applies, keeping the line poisoned if it has
       become so.
     - Test ``pair_ecc_parked`` (ECC errors injected on a parked half,
       under LAM_ECC). *closed*
   * - R21
     - Blocks B1 to B8 and C1 to C8 share cache set S. Single misses to
       line 1 of each B and line 0 of each C are taken in, and then pairs on
       all sixteen blocks. Line 0 of each B is cached in slice 0 and line 1
       of each C in slice 1, so those halves probe, park and fill set S in
       both slices. Each single waits for a way that only parked halves
       hold, and each other half waits for its line's lock behind a single,
       not for a way, so no way wait ends. Both slices hang.
     - High (hang)
     - While a set hold is raised, each parked half in that set whose pair
       is undecided withdraws. Its pair fails with ``ST_RETRY``, and its
       final slot unpins its way for the waiting miss.
     - Test ``pair_set_hold_withdraw`` (this case); the pair model with
       single misses in the shared set. *closed*
   * - R22
     - Extent E denies host 2. Host 2 sends a READ pair A on block K, and
       host 0 then a READ pair B on K, granted after A. Both halves of A
       fail their access check at intake. In slice 0 a burst of read
       returns holds D0, so A's error slot waits in the error queue while
       B's half hits and completes, and slice 0 records B before A while
       slice 1 records A before B. A checker that holds a line at a half's
       record until its partner's record appears deadlocks.
     - Low (checker)
     - None in the RTL: an intake-error half takes no lock entry and
       changes nothing. The specification (Pair order) keeps the order
       rule for pairs without intake errors and has a checker replay an
       intake-error half alone.
     - Test ``pair_error_order`` (this case, the order of pairs without
       intake errors checked in both slices). *closed*
   * - R23
     - Block K maps to cache set S, its line 1 is cached and line 0 is not.
       Seven hosts stream READ misses to other lines of S in slice 0, which
       allocate no way, so every way of S stays free. A CAS pair on K
       misses in slice 0, and each of its attempts meets intake looking up
       S in the same cycle. After 64 cycles the half leaves with no line,
       and the pair is answered ``ST_RETRY`` every time it is sent while
       the stream lasts.
     - Medium (livelock of one pair)
     - A half leaves for a retry only at an attempt that finds no way it
       could take. If a way is free, the half raises the set hold as a
       single miss does, and drops it once it has its way or, if the set
       fills first, when it leaves.
     - Test ``pair_way_wait_free_set`` (this case, six start offsets, each
       pair applied with a set hold raised); R16 and R21's tests with the
       fix. *closed*
