Planted faults
==============

The table ``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, each a
one-line change to a unit of the RTL. ``make mutants`` copies the tree once
per row into ``build/mutants/``, changes the line in that copy and runs the
row's test on it. The design itself is never changed. A row names either a
simulation test, ``alu-test`` for the ALU testbench, or an equivalence proof
as ``proof:NAME``, which runs ``dv/mutants/proofs/NAME`` against the copy.

Each test also runs once on an unmutated copy, and a kill only counts against
a test that passes there. A test is cut off after ``MUTANT_TIMEOUT`` seconds
(900, as for the test suite) and a proof after ``MUTANT_PROOF_TIMEOUT`` seconds (1800). A time-out
is never a kill. The testbench's own cycle watchdog is.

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
mutated copy as ``gate``, with the default build's parameters. Two methods
are used.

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
``valid_d4`` fails ``fadd_narrow``.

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

What is not proved
------------------

* The other builds. Every proof elaborates the default parameters.
* For M01, that the mutated lane valid is high whenever the unmutated one
  is. It is one line of ``lam_alu_fp`` and was read, not proved.
* For M26, the first cycle (C above).
* For M16, any reading of the X other than 0. Read as 1 it is not
  equivalent.
* Starts where a matched flop differs between the copies (A above). Both
  copies start with X in the simulator.

Results
-------

.. list-table:: Results of ``make mutants``
   :header-rows: 1

   * - Outcome
     - Rows
   * - killed
     - 24
   * - equivalent
     - 5 (M01, M14, M16, M25, M26)
   * - waived
     - 1 (M22)
   * - survived
     - 0

The figures come from one run of ``make mutants`` on eight jobs, which took
22 minutes on a machine shared with other work at a load average of 40 to
50. In that run the unmutated ``plru_victims`` hit the time limit of 600 s
then in force, so M19 was run again alone with the 900 s limit, and was
killed. The proofs took the times below, as wall clock and as the CPU time
that the tools reported.

.. list-table:: Proof times in ``make mutants``
   :header-rows: 1

   * - Row
     - Proof
     - Wall clock
     - CPU
   * - M01
     - ``lam_alu_fp.sby``
     - 1025 s
     - 344 s over four tasks
   * - M14
     - ``lam_alu_fp.sby``
     - 662 s
     - 368 s over four tasks
   * - M25
     - ``lam_alu_fp_lane.ys``
     - 296 s
     - 31 s
   * - M26
     - ``lam_csr.ys``
     - 266 s
     - 27 s
   * - M16
     - ``lam_intake.ys``
     - 37 s
     - 3 s
