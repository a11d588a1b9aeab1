Coverage
========

``make coverage`` measures line and branch coverage of the RTL and the bins
of the testbench's cover groups on the default build, and on every build
with ``BUILD=all``. The counts of all runs are merged, and the target fails
below 90% of lines or of branches, or when any bin is never hit. The groups
are sampled by modules in ``dv/tb/`` that are bound into the design and
listed in ``dv/coverage.f``. The test build of the simulator does not read
them.

CI measures the default build only, and the release runs measure every
build. A run over the default and minimal builds gave the same line and
branch figures as the default build alone, and the default build reaches
every bin on its own. On release 1.1 the default build reached 3,100 of
3,119 lines and 1,316 of 1,339 branches, and all seven builds together 3,106
and 1,318.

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

Directed cases
--------------

Two tests exist to reach bins that the rest of the suite does not:

- ``bi_holder_classes`` sends each class of operation from host 0 to a line
  with no holder, one, four and eight holders, and checks that exactly the
  changing operations send one BI per holder.
- ``bi_recall_outcomes`` fills three filter sets with lines that hosts 0 and
  1 hold and recalls one victim of each. Host 0 answers the first recall and
  never answers the second, which marks it. The third recall and an extent
  write that removes host 0 must then send host 0 no BI, and host 0's READ_S
  is refused.
