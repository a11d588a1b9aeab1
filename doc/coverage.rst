Coverage
========

``make coverage`` measures line and branch coverage of the RTL and the bins
of the testbench's cover groups on the default build, on every build with
``BUILD=all``, and on one other build alone with ``BUILD=<build>``. A build
measured alone runs the whole suite, as the default build does, and under
``BUILD=all`` the option builds run their short list. The counts of all runs
are merged, and the target fails below 90% of lines or of branches, or when
any bin is never hit. The groups are sampled by modules in ``dv/tb/`` that
are bound into the design and listed in ``dv/coverage.f``. The test build of
the simulator does not read them.

The groups of ``lam_cov_pair`` are built only where LAM_PAIR is on. The
other groups are built in every build. We have not measured a build without
LAM_BI alone, and we expect it to miss back-invalidation bins.

``dv/coverage_exclusions.txt`` holds the lines left out of the counts, each
with its reason. All four ranges are case arms that end in ``return``
inside a function, which Verilator 5.052 counts as never run although the
function runs. An exclusion of a file that no measured build elaborates (the
park unit in ``no_pair``) is noted in the report and does not fail it.

CI measures the default build only, and the release runs measure every
build. A run over the default and minimal builds gave the same line and
branch figures as the default build alone, and the default build reaches
every bin on its own. On release 1.1 the default build reached 3,100 of
3,119 lines and 1,316 of 1,339 branches, and all seven builds together 3,106
and 1,318 (``make coverage BUILD=all``).

Figures
-------

We measured the builds below at SEED=1, first on the revision that added the
pair cover points and then on release 1.2. ``BUILD=all`` was not run on
either.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Result
   * - ``make coverage``
     - 99.3% of lines (3,524 of 3,548), 98.3% of branches (1,485 of
       1,511), 160 of 160 bins, 4 exclusions, 226 runs of which one known
       issue is left out of the counts
   * - ``make coverage``, release 1.2 (in its two-core ``.ci/run``)
     - 99.3% of lines (3,526 of 3,550), 98.3% of branches (1,487 of
       1,513), 160 of 160 bins, 4 exclusions, 232 runs of which one known
       issue is left out of the counts
   * - ``make coverage BUILD=no_pair``, release 1.2
     - 96.6% of lines (3,270 of 3,386), 96.4% of branches (1,378 of
       1,430), 136 of 136 bins (the pair groups are not built), 4
       exclusions, 232 runs of which one known issue is left out of the
       counts. The run failed on that test before its line for this build
       was added to the known-issue list, and the report was made again
       from the same runs

The units of the two-line operations and the cache, from the report of
``make coverage``:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``lam_pair``
     - 68 of 68
     - 34 of 34
   * - ``lam_pair_park``
     - 52 of 52
     - 27 of 27
   * - ``lam_sarb``
     - 46 of 46
     - 26 of 26
   * - ``lam_hport``
     - 198 of 198
     - 94 of 94
   * - ``lam_lcache_issue``
     - 292 of 292
     - 46 of 46
   * - ``lam_lcache_miss``
     - 57 of 57
     - 27 of 27
   * - ``lam_lcache_pipe``
     - 190 of 190
     - 82 of 82
   * - ``lam_lcache_ready``
     - 70 of 70
     - 33 of 33
   * - ``lam_lcache_retire``
     - 278 of 278
     - 73 of 73
   * - ``lam_lcache_tag``
     - 94 of 94
     - 44 of 44

The park unit's three excluded lines are the arms of its outcome function.
A run of ``make coverage`` before they were excluded reported 52 of 55
lines and 27 of 30 branches for it.

Cover groups
------------

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Group
     - Module, sampled at
     - Bins
   * - ``slot_outcome_cg``
     - ``lam_cov``, trace
     - Record kind against status and poison, the 13 pairs that the
       specification allows
   * - ``combined_reduction_cg``
     - ``lam_cov``, host requests
     - F32, BF16 and F16 against a contribution of -0, +0 or an sNaN
   * - ``fill_error_cg``
     - ``lam_cov``, trace and AXI read
     - SLVERR or DECERR on a fill, against 1 to 7 or 8 and more waiters
   * - ``extent_revoke_cg``
     - ``lam_cov``, APB
     - Hosts or atomics removed while requests to the extent are in flight
   * - ``cas_fold_cg``, ``eviction_race_cg``
     - ``lam_cov``, trace
     - A CAS taken in before a fold of its line, and an integer or FP posted
       op taken in before its line's eviction
   * - ``fp_result_cg``
     - ``lam_cov_fp``, FP ALU
     - FETCH_FADD, rounded add, accumulate and fold against the class of
       the result
   * - ``issue_state_cg``
     - ``lam_cov_issue``, issue stage
     - Request class against the state of the line it meets
   * - ``holders_cg``
     - ``lam_cov_bi``, host requests
     - READ, READ_S, EVICT, WRITE, fetching and posted ops taken in
       without an intake error, against the number of holders of the line
       at acceptance (none, one, two to seven, all eight)
   * - ``recall_cg``
     - ``lam_cov_bi``, BI channels and APB
     - A recall BI answered, timed out, or left out because its host is
       marked
   * - ``grant_cg``
     - ``lam_cov_bi``, trace
     - READ_S granted, refused, and refused with the host marked
   * - ``order_cg``
     - ``lam_cov_bi``, BI and response channels
     - A BI for a line reaches a host before or after the response of its
       READ_S of that line
   * - ``pair_outcome_cg``
     - ``lam_cov_pair``, slice trace, votes and intake
     - Pair class (READ, WRITE, fetching other than CAS, CAS) against the
       outcome (applied, CAS mismatch, poison, retry, intake error), the 15
       pairs that the specification allows
   * - ``vote_order_cg``
     - ``lam_cov_pair``, votes
     - The half in slice 0 votes first, the half in slice 1 votes first, or
       both vote in one cycle
   * - ``pair_meet_cg``
     - ``lam_cov_pair``, intake and votes
     - A single request on a pair's line ahead of the pair, and one taken in
       behind it while a half of the pair is parked
   * - ``pair_bi_wait_cg``
     - ``lam_cov_pair``, slice BI ports
     - A half in slice 0 or in slice 1 sends BIs for its line and waits for
       them
   * - ``pair_extent_cg``
     - ``lam_cov_pair``, extent table and intake
     - An extent update waits for a half in slice 0 or in slice 1

Back-invalidation from the ports
--------------------------------

``lam_cov_bi`` sees only the ports and the trace, so it keeps its own record
of holders and marks. A host becomes a holder of a line at the ``TR_OP``
record of its granted READ_S, and stops being one at the record of its
EVICT, at the record of any changing operation on the line, when a recall BI
to it ends, and when it is marked. Records with an intake error are ignored.

A BI is followed from the first cycle b in which it is valid at its port.
With T the value last written to BI_TIMEOUT, a BI_ACK with its identifier
transferred before cycle b + T - 2 is counted as its answer. Otherwise the BI
is counted as timed out at that cycle, and its host is marked. A BI_ACK in
cycle b + T - 2 itself is late. A host is also marked when a read of
BI_UNRESP shows its bit, and a write of 1 to the bit clears the mark. The
BIs still pending for a host when it is marked end with the mark and count
as left out, and their lines are not counted again.

A recall leaves out a holder that was marked while it held the line. This is
counted when the first BI of a recall for the line is presented to another
host, and when an extent write completes that removes the marked host from
the line's extent, whose walk sends it nothing. For the extent write only
the hosts already marked in its setup cycle are counted, since the walk
starts after it.

A READ_S counts as outstanding at its host from its acceptance until its
response is transferred, and a BI taken in the cycle of that transfer counts
as before it. A BI taken after the response counts as after it only when a
changing request to the line was accepted while the READ_S was outstanding
and has no ``TR_OP`` record yet, so that the two were in flight together.
The change's record ends the race, whether or not it sent a BI.

Limits of the port view
~~~~~~~~~~~~~~~~~~~~~~~

The deadline b + T - 2 is exact on an idle engine. Two cases can be counted
wrongly under traffic:

- A BI presented later than four cycles after its request can time out
  before b + T - 2. An answer in that gap is counted as in time, and its host
  is counted as marked only once a read of BI_UNRESP shows it.
- When a slice takes several timeouts in one cycle, each waits a cycle for
  the ones before it, so a BI_ACK shortly after b + T - 2 can still be an
  answer. The BI is then counted as timed out.

A reservation recall that happens to run during an extent write is not
checked for left-out holders. None of these cases decides a pass or a
failure, because the scoreboard and the copies checker do the checking.

Two-line operations
-------------------

``lam_cov_pair`` is bound into ``lam_top`` and watches the requests that
each slice takes from the slice arbiter, the votes and decisions between the
slices and lam_pair, each slice's trace before the trace port, the BIs that
each slice presents to the ports and the extent table's update requests. A
request is counted as in flight in its slice from its intake to its
``TR_OP`` record. FLUSH is not followed. The groups are built only in a
build with LAM_PAIR, and the report fails if a build that has the option
records none of their bins, or one without it records any.

The class of a pair is its opcode: READ, WRITE, CAS, or one of the other
fetching operations. Its outcome is taken when both ``TR_OP`` records of its
pair entry have appeared:

- applied, when a record has ``applied`` set,
- intake error, when a record has a decode, access or request error,
- retry, when a record has ``ST_RETRY``,
- poison, when a half voted no with class other, that is on a poisoned line
  or after its fill was answered SLVERR or DECERR, which poisons the line,
- CAS mismatch, when a half voted no because its compare failed.

Where two apply, the one higher in this list is counted. A message that fails
the port's pair checks is also counted as an intake error of its opcode's
class, when it is taken in by its slice with the error mark.

Five of the twenty combinations cannot happen, and they are not bins:

- A READ pair has no mismatch, poison or retry outcome. A READ half casts no
  vote, so a READ pair is applied unless it has an intake error, and a READ
  half whose memory read fails is still applied.
- A WRITE pair and a pair of another fetching operation have no CAS
  mismatch, because only CAS compares. A WRITE half on a poisoned line votes
  yes, so the poison outcome of a WRITE pair comes from a failed fill only.

The vote order is sampled at the second of a pair's two votes, so READ pairs
are not counted. A withdrawal is not a vote here.

A single request meets a pair ahead of it when the single is still in flight
on the half's line when the half is taken in by that slice. It meets a pair
behind it when it is taken in on the line of a half that has voted yes and
has not yet received its decision. A pair half's BI wait is counted when a
port takes a BI from a slice that is not a recall, for a line whose earliest
change in flight in the slice's intake order is a pair half. An extent update is
counted against a half when the half is in flight in its slice, on a line of
the extent, in any cycle between the update's request to the extent table
and its completion.

Directed cases
--------------

The pair bins need no directed test of their own. The pair tests of the
suite reach every one of them at SEED=1 in ``make coverage``.

Two tests exist to reach bins that the rest of the suite does not:

- ``bi_holder_classes`` sends each class of operation from host 0 to a line
  with no holder, one, four and eight holders, and checks that exactly the
  changing operations send one BI per holder.
- ``bi_recall_outcomes`` fills three filter sets with lines that hosts 0 and
  1 hold and recalls one victim of each. Host 0 answers the first recall and
  never answers the second, which marks it. The third recall and an extent
  write that removes host 0 must then send host 0 no BI, and host 0's READ_S
  is refused.
