Planted faults
==============

The table ``dv/mutants/mutants.tsv`` holds 46 deliberate test bugs, each a
one-line change to a unit of the RTL. ``make mutants`` copies the tree once
per row into ``build/mutants/``, changes the line in that copy and runs the
row's test on it. The design itself is never changed. A row names either a
simulation test, ``alu-test`` for the ALU testbench, or an equivalence proof
as ``proof:NAME``, which runs ``dv/mutants/proofs/NAME`` against the copy.

Each test also runs once on an unmutated copy, and a kill only counts against
a test that passes there. A test is cut off after ``MUTANT_TIMEOUT`` seconds
(900, as for the test suite) and a proof after ``MUTANT_PROOF_TIMEOUT`` seconds (1800). A time-out
is never a kill. The testbench's own cycle watchdog is.

Draws
-----

Rows are drawn with ``dv/mutants/draw.sh COUNT SEED FILE...``. The script
lists every line of the files to which one of its operators applies, sorts
the lines into control and data lines, and takes half of the rows from each
with ``shuf`` seeded by SEED. The test of each row is named before the table
is committed, and the table is committed before any run. A later draw only
adds rows, and a row leaves the table only if its copy does not build or its
line is gone.

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Rows
     - Seed
     - Files
   * - M01 to M30
     - not recorded
     - units of the slice, the front end, the ALU and ``lam_pkg``
   * - M31 to M38
     - 1121
     - ``lam_sfilt.sv``, ``lam_bi_trk.sv`` and ``lam_bi_trk_pick.sv``, four
       control and four data rows
   * - M39
     - 1122
     - the same three files, one data row
   * - M40 to M47
     - 1123
     - ``lam_pair.sv`` and ``lam_pair_park.sv``, four control and four data
       rows

M35 fell on a continuation line of the parameter check in ``lam_bi_trk``.
Its copy stops at elaboration on the check's ``$error``, so the row left the
table and M39 was drawn in its place. The script does not skip the lines of
such checks, so a later draw can hit one again.

Outcomes
--------

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Outcome
     - Meaning
     - Passes
   * - killed
     - The test fails on the copy and passes without the mutant.
     - yes, unless the note says the mutant is equivalent
   * - equivalent
     - The proof shows the copy equal to the design, and the note says
       why.
     - yes
   * - waived
     - The test passes, and the note starts with ``waived:`` and gives the
       reason. At most two rows may be waived.
     - yes
   * - survived
     - The test passes and nothing waives it.
     - no
   * - failed
     - The mutated line was not found, the copy did not build, the test
       timed out or fails without the mutant, or the proof failed, timed out
       or could not run.
     - no

Lines move as the RTL changes, so the runner looks for the recorded text at
the recorded line first, and then for the one line of the file with exactly
that text. If the text is on several other lines, or on none, the row fails
until the table is updated.

Equivalence proofs
------------------

A proof reads the unit from the unmutated copy as ``gold`` and from the
mutated copy as ``gate``, with the default build's parameters except where
the table says otherwise. Two methods are used.

.. list-table::
   :header-rows: 1
   :widths: 22 12 36 30

   * - Proof
     - Rows
     - Method
     - Assumptions
   * - ``lam_intake.ys``
     - M16
     - Yosys equivalence passes on ``lam_intake``
     - A, B
   * - ``lam_csr.ys``
     - M26
     - Yosys equivalence passes on ``lam_csr``, over two cycles, with
       ``pslverr_q`` unmatched
     - A, B, C
   * - ``lam_alu_fp_lane.ys``
     - M25
     - Yosys equivalence passes on ``lam_alu_fp_lane``, with the F64 fields
       of the high element's second unpacker unmatched
     - A, B
   * - ``lam_alu_fp.sby``
     - M01, M14
     - SymbiYosys, k-induction of depth 5 with Bitwuzla, four tasks
     - D, E
   * - ``lam_sfilt.ys``
     - M38
     - Yosys equivalence passes on ``lam_sfilt`` at 64 sets (the slice64
       build), with a bound on the write queues proven in the same run
     - A, F, G
   * - ``lam_pair.ys``
     - M45
     - Yosys equivalence passes on ``lam_pair`` with its 32 entries
     - A, B

The Yosys equivalence passes match the signals of the two copies by name,
then prove every matched signal and every output equal
(``equiv_simple``, ``equiv_induct``) and fail if any is left unproven
(``equiv_status -assert``). The assumptions are:

* A. Every matched flop starts with the same value in both copies. The proof
  then holds from any such start, reset included.
* B. Every X constant is read as 0 in both copies (``setundef -zero``).
* C. The first cycle is not covered, since ``pslverr_q`` has no partner to
  start from. That cycle is a reset cycle, in which PREADY is held low.
* D. Reset is held in the first cycle and may return in any later one.
* E. The two parts are joined by reasoning, as below.
* F. In ``lam_sfilt.ys`` every X constant is read as 1 in both copies
  (``setundef -one``) instead of 0.
* G. The filter RAMs are black boxes. The two copies of each RAM are merged
  into one, whose inputs must be proven equal. ``equiv_induct`` has no model
  of a black box, so it leaves the RAMs out and takes their read data as
  free.

``lam_alu_fp.sby`` has four tasks. ``merge_gold`` and ``merge_gate`` run
the harness ``lam_alu_fp_merge.sv`` on each copy of ``lam_alu_fp``. It
asserts that a lane's result is merged only three cycles after that lane's
adder took a valid input, with no reset in between. ``fadd_wide`` and
``fadd_narrow`` run ``lam_alu_fadd_pair.sv`` on the 64-bit and the 32-bit
adder. It feeds the adder of each copy the same operands with separate
valids, and asserts that results and flags agree three cycles after both took
a valid input. The adders' other loads are free.

For M14 the unmutated lam_alu_fp merges only results the pair harness
compares, so the outputs agree. For M01 the adders are unchanged, and the
mutated valid of a lane is high whenever the unmutated one is. That last step
was read from the code and is not part of the proof.

We checked once by hand that each proof can fail. On rows that the tests
kill, ``lam_intake.ys`` fails on M09, ``lam_csr.ys`` on M24 and
``lam_alu_fp_lane.ys`` on M30. ``lam_alu_fp.sby`` fails on two faults planted
in a scratch copy for the check: ``valid_d6`` taken from ``valid_d4`` in
``lam_alu_fp`` fails ``merge_gate``, and the adder's result loaded on
``valid_d4`` fails ``fadd_narrow``. ``lam_sfilt.ys`` fails on M36, which the
tests kill, with 512 cells of ``pinned_q`` unproven. ``lam_pair.ys`` fails
on M47 with 64 cells unproven and on M41 with 32.

Reads past the end of the mask
------------------------------

M16 and M17 turn ``<`` into ``<=`` in a loop over the 64 mask bits, so the
last iteration reads bit 64, which does not exist. The language makes that
read X.

* M16 compares the missing bit with itself, and an if with an X condition is
  not taken, so the simulator behaves as before. The proof reads the X as 0.
  Read as 1 (``setundef -one``), the proof fails on ``whole_mask``, and every
  posted op on 2-, 4- or 8-byte elements would be refused. The row stays
  equivalent under the simulator's reading, and a synthesis tool that
  resolves the X to 1 would build a different design.
* M17 sets the F64 write enable of lane 8 to X. The merge and the adder skip
  it in simulation, but gates may not. The ALU testbench checks that every
  lane enable of a known FP slot is known, which kills M17.

Reads past the end of a write queue
-----------------------------------

M38 turns ``<`` into ``<=`` in the snoop filter's row view, in the loop over
the four entries of a way's write queue. The last iteration reads entry 4,
which does not exist, and compares its set with the row's. The compare is X,
and the iteration is guarded by ``4 < queue_count_q``.

* The simulator never takes the iteration, since its condition is either 0
  or X.
* A queue holds at most three writes. A release pushes at most one write a
  cycle against one pop, and a recall end or a reservation pushes only while
  the queue holds at most one. The guard is therefore never true, under any
  reading of the X.
* ``lam_sfilt.ys`` reads the X as 1 (F above), the reading under which the
  iteration could act. It adds an equivalence cell that ties bit 2 of each
  queue count to 0, so the bound is proven by induction together with the
  copies' other signals. Without those cells the proof fails at 64 sets,
  with 288 cells unproven.

Reads past the end of the free entries
--------------------------------------

M45 starts the loop of ``lowest_set`` in ``lam_pair`` at ``ENTRIES + 1``
instead of ``ENTRIES - 1``. The function picks the entry that the pair unit
offers next, and its loop runs from the highest bit down, so the lowest set
bit is written last. The first two iterations read bits 33 and 32 of the
32-bit vector, which do not exist.

* The simulator reads them as X and does not take the if, so it never
  writes the result there.
* Read as 0 by ``lam_pair.ys`` (B above), the if is not taken either.
* Read as 1, the two iterations write 1 and then 0, since an entry index
  has five bits and 32 wraps to 0. The loop then goes on from 0, the value
  that the unmutated function starts from. We ran ``lam_pair.ys`` once by
  hand with ``setundef -one`` and it proved the copies equal as well.

What is not proved
------------------

* The other builds. Every proof but ``lam_sfilt.ys`` elaborates the default
  parameters.
* For M01, that the mutated lane valid is high whenever the unmutated one
  is. It is one line of ``lam_alu_fp`` and was read, not proved.
* For M26, the first cycle (C above).
* For M16, any reading of the X other than 0. Read as 1 it is not
  equivalent.
* Starts where a matched flop differs between the copies (A above). Both
  copies start with X in the simulator.
* For M45, a ``lam_pair`` with other than 32 entries. Every build has 32.
  With fewer entries and the X read as 1, the mutated function would
  return ``ENTRIES`` for a vector with no bit set instead of 0. This was
  read, not run.
* For M38, the default size of 512 sets and the filter of slice 1
  (``SLICE_ID`` 1). Two runs at 512 sets were killed by the system after
  about ten minutes with the shared machine's memory nearly full, and a
  third was stopped after 15 minutes, still in ``equiv_simple``. The loop that M38 changes does not
  depend on the set count, which was read, not proved.

Results
-------

.. list-table:: Results of ``make mutants``
   :header-rows: 1

   * - Outcome
     - Rows
   * - killed
     - 37
   * - equivalent
     - 7 (M01, M14, M16, M25, M26, M38, M45)
   * - waived
     - 2 (M22, M32)
   * - survived
     - 0
   * - failed
     - 0

The figures come from one run of ``make mutants`` with ``MUTANT_JOBS=1``,
which took 1478 s on a machine shared with other work, at load averages
between 6 and 10 where we looked. The 17 unmutated tests took part of that
time, and CI takes them from its own ``make test`` instead. The eight rows on
the pair units took 73 s of it. The two-core ``.ci/run`` of release 1.2
gave the same outcome for every row in 741 s on two jobs, with the
filter's rows at their lines after the walk's row-view change. The table
holds two waived rows, the most it may hold, so a row drawn later must be
killed or proved equivalent.

The rows on the snoop filter and the BI tracker ended as below. A kill by a
checker means a concurrent assertion of the unit's bound checker failed in
the test.

.. list-table:: Rows on the back-invalidation units
   :header-rows: 1
   :widths: 8 22 24 46

   * - Row
     - Unit
     - Test
     - Outcome
   * - M31
     - ``lam_bi_trk_pick``
     - ``bi_random``
     - killed by ``bi_done_expected_a`` and ``lock_done_once_a``
   * - M32
     - ``lam_sfilt``
     - ``bi_extent_revoke``
     - waived, see the note in the table
   * - M33
     - ``lam_sfilt``
     - ``bi_random``
     - killed by the scoreboard, a BI to a host that is not a recorded
       holder
   * - M34
     - ``lam_sfilt``
     - ``bi_random``
     - killed by ``queue_no_overflow_a``
   * - M36
     - ``lam_sfilt``
     - ``bi_set_pinned``
     - killed by the scoreboard, a WRITE recorded while a holder had no BI
   * - M37
     - ``lam_bi_trk``
     - ``bi_unresponsive_host``
     - killed by ``pair_ends_in_time_a``
   * - M38
     - ``lam_sfilt``
     - ``proof:lam_sfilt``
     - equivalent
   * - M39
     - ``lam_bi_trk``
     - ``bi_random``
     - killed by ``masks_are_open_pairs_a``

The rows on the pair units ended as below. We named ``smoke`` for M40 and
M42 because they act from reset on, before any pair is sent.

.. list-table:: Rows on the pair units
   :header-rows: 1
   :widths: 8 22 24 46

   * - Row
     - Unit
     - Test
     - Outcome
   * - M40
     - ``lam_pair_park``
     - ``smoke``
     - killed by ``final_once_a``, since the final report left on by reset
       names no live entry in the first cycle after it
   * - M41
     - ``lam_pair``
     - ``pair_slice``
     - killed by ``decision_once_a`` and ``decision_for_parked_a``
   * - M42
     - ``lam_pair_park``
     - ``smoke``
     - killed by ``withdraw_parked_once_a``
   * - M43
     - ``lam_pair``
     - ``pair_slice``
     - killed by ``offer_any_free_a``
   * - M44
     - ``lam_pair_park``
     - ``pair_slice``
     - killed by ``park_entry_free_a``
   * - M45
     - ``lam_pair``
     - ``proof:lam_pair``
     - equivalent
   * - M46
     - ``lam_pair_park``
     - ``pair_slice``
     - killed by the test, with pairs answered ``ST_RETRY`` in three of
       its four steps
   * - M47
     - ``lam_pair``
     - ``pair_slice``
     - killed by ``offer_lowest_a``

M46 lets every half that has been parked for two cycles withdraw, whether
its set is held or not. The step with a CAS pair on one cached and one
missing line should kill it at any seed, since the cached half stays parked
for the whole fill of the other. We ran seed 1 only. The FETCH_ADD pairs on two missing lines catch it
only when the two fills return at least three cycles apart.

The proofs took the times below, as wall clock and as the CPU time that the
tools reported.

.. list-table:: Proof times in ``make mutants``
   :header-rows: 1

   * - Row
     - Proof
     - Wall clock
     - CPU
   * - M01
     - ``lam_alu_fp.sby``
     - 25 s
     - 115 s over four tasks
   * - M14
     - ``lam_alu_fp.sby``
     - 19 s
     - 89 s over four tasks
   * - M38
     - ``lam_sfilt.ys``
     - 202 s
     - 201 s
   * - M26
     - ``lam_csr.ys``
     - 16 s
     - 16 s
   * - M25
     - ``lam_alu_fp_lane.ys``
     - 12 s
     - 12 s
   * - M16
     - ``lam_intake.ys``
     - 5 s
     - 4 s
   * - M45
     - ``lam_pair.ys``
     - 3 s
     - 3 s

Planted faults against the back-invalidation checks
---------------------------------------------------

The back-invalidation checks of the scoreboard, the copies checker and the
BI tests were made as strict as their rules. To see each stricter check fire,
we planted one engine fault per check in a scratch copy of the tree and ran
one test on it with seed 11. These are deliberate test bugs, applied to
copies only. They are not rows of the mutant table, nothing of them is in
the RTL, and ``make mutants`` does not run them.

Every copy also had the six ``env.copies.mark(...)`` calls of the BI rule,
lock and mark tests removed, because the copies checker no longer has that
function and the test package does not build with them. Where a rule asks
for a condition that no line gives (a long wait, an old timeout), the plant
is the closest one- or two-line change, and the table says what was
planted. The old testbench is the scoreboard, copies checker, BI coverage and
BI tests of the commit before the stricter checks, run on the same copy
with the current host agent, whose reset of a host calls the old checker's
``unmark`` in place of ``forget``.

.. list-table:: Planted faults against the back-invalidation checks
   :header-rows: 1
   :widths: 16 30 12 26 16

   * - Rule
     - Planted change
     - Test
     - What fired first in the testbench
     - Old testbench
   * - Copies at an extent write
     - ``lam_bi_trk``: a recall's hosts leave out every host with a BI of
       any source pending (``request_hosts = sfilt_bi_recall_hosts &
       ~lock_pending``, with ``lock_pending`` the OR of ``pend_q``). No
       age of T − 64 is planted.
     - ``bi_extent_recall``
     - copies checker, cycle 3127: host 1 still holds line 0x400cb0 when
       the write removing it from extent 1 completes. The test then fails
       on host 1 getting no BI. ``masks_are_open_pairs_a`` fired before.
     - fires the same, since the plant also drops BIs pending less than
       T − 64 cycles
   * - A possible mark after a late answer
     - ``lam_bi_trk``: a host whose BI_ACK came within 16 cycles of its
       deadline is left out of every later lock BI (sticky ``late_q``)
     - ``bi_timeout_cycles``
     - scoreboard, cycle 6325: the WRITE of line 0x6866 recorded while
       host 1, a holder, had no BI. The copies checker fired in the same
       cycle. ``masks_are_open_pairs_a`` fired before.
     - scoreboard silent on that WRITE, copies checker first at 6486
   * - A holder with no BI
     - ``lam_lock``: ``next_wait`` without its holder term, so a change
       handed to a waiter goes ahead without BIs. The plant has no wait
       of more than T.
     - ``bi_random``
     - scoreboard, cycle 3112: FETCH_ADD of line 0x4013d6 recorded while
       host 4, a holder, had no BI. ``change_without_holders_a`` fired
       before.
     - fires too (cycle 2306), since the plant also acts on short waits
   * - Must-grant
     - ``lam_lcache_issue``: a READ_S at the head is refused when its
       cache line holds poison (``head_granted`` and
       ``!tag_issue_info.poison``)
     - ``bi_random_errors``
     - scoreboard, cycle 3537: grant 0 for a READ_S of line 0x1e593 with
       no condition that allows it. No RTL assertion.
     - fires the same, since the plant does not wait for a pending
       rewrite
   * - Grant 0 after a lowered timeout
     - ``lam_csr``: a BI_TIMEOUT write that lowers the value is dropped
     - ``bi_timeout_cycles``
     - the test: T 0 has its interrupt at timeout + 1027 and BI_UNRESP
       shows no timeout. The scoreboard stayed silent.
     - the same test checks fire, scoreboard silent
   * - One count per mark
     - ``lam_bi_trk``: a slice also counts a timeout for each host whose
       open pairs another slice's mark ends
     - ``bi_host_late_never``
     - the test: phase 0 counts 2 new timeouts, 1 expected.
       ``timeout_counted_a`` fired before.
     - passes
   * - Generation after a timeout
     - ``lam_bi_trk``: a recall slot whose last use timed out keeps its
       generation on reuse (sticky ``timed_q``)
     - ``bi_late_ack``
     - the test: both uses of recall slot 0 have generation 1.
       ``unit_gen_a`` fired before.
     - the test fails on its late BI_ACK check only

Three plants were not caught by the tests run on them, and these are open:

* Grant 0 one cycle late (``lam_lock`` reads BI_UNRESP through a register
  for the grant, so grant 0 starts 10 cycles after the mark, not 9).
  ``bi_marked_latency`` and ``bi_mark_rules`` passed on it.
  ``bi_unresponsive_host`` failed only with the errors it then also gave
  without a plant (see below). We did not look for a READ_S of the marked host
  recorded exactly nine cycles after the mark in these runs.
* A READ_S answered with an error refused (``ret_granted`` and
  ``!ret.err``). Its response carries an error status, which excuses grant
  0, so ``bi_random_errors`` passed. A READ_S refused while the poison
  rewrite of its own line is pending, with the rewrite as its only reason,
  was not planted.
* Every extent write refusing READ_S reservations from its snapshot to its
  write (``lam_slice``, intake's BI_UNRESP input ORed with the update).
  ``bi_corner_cases`` and ``bi_extent_revoke`` passed with no READ_S
  refused, and ``progress_storm`` sends no READ_S. Why no READ_S met the
  plant in the first two was not looked into.

The plants were run on a testbench that did not yet end a BI withdrawn at
its host's mark, or read BI_UNRESP at the late host's mark in
``bi_timeout_cycles``. On that testbench without a plant,
``bi_host_late_never``, ``bi_unresponsive_host`` and ``bi_timeout_cycles``
failed for those reasons, and ``bi_extent_recall``, ``bi_random``,
``bi_random_errors`` and ``bi_late_ack`` passed at seed 11. The messages in
the table are ones that the tree without a plant does not give. The plants
were not run again on the testbench that ends withdrawn BIs.
