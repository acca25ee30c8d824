.. ============================================================================
.. verification.rst : Moab-ME verification plan and coverage
.. ============================================================================

=============================
Moab-ME Verification Plan
=============================

1 Approach
==========

The block is checked against ``interface.rst`` by a Python and NumPy
transaction-level model (``dv/model``) and a module-based top-level
testbench (``dv/tb``). The model and the tests are written from the
specification alone. Expected records, completions and averaged planes come
from the model, never from the design. The testbench drives APB4 through a
bus-functional task, serves the AXI4 master from a memory model with
per-session windows, random latency, reordering, interleaving, backpressure
and error injection, and compares memory with the model after every case.
The hardest units also have testbenches of their own in ``dv/unit``.

Cases come from ``dv/tests/gen_cases.py``. ``make test`` runs every unit
testbench, the model self-test and the short top-level cases. The long cases
(acceptance, fair sharing and isolation) run under their own targets.

2 Coverage goal
===============

The goal is the one of the requirements: 90% of the RTL's lines and of its
branches, every exclusion with a written reason, and every cover point of
section 4 hit. Toggle coverage is reported as well, without a goal.

``make coverage`` measures it. It builds every unit testbench and the
top-level simulator again with ``--coverage-line --coverage-toggle
--coverage-user`` in ``build/cov``, runs the same unit tests and the same
short top-level cases as ``make test``, two at a time, and has each run
write its own data file. ``verilator_coverage`` merges them into
``merged.dat`` and ``merged.info`` and annotates the sources in
``build/cov/annotate``. ``dv/tb/cov_report.py`` then prints the figures.

The figures are taken as follows.

* Only points in files under ``rtl/`` count. Testbench code is not measured.
* Verilator has no branch metric of its own. Every arm of an ``if``, ``else``
  and ``case`` is a line coverage point of type branch, and these points are
  given as the branch figure. The other line coverage points are
  straight-line blocks.
* The line figure counts source lines. A line is hit when a block or a
  branch arm that spans it is hit, which is how ``merged.info`` counts it.
  The block figure is printed beside it.
* A point counts as hit when any instance of its module hits it, under any
  parameters, so a unit that runs in its own testbench and in the top is
  counted once.
* ``--coverage-expr`` is available in Verilator 5.052 but is not used.
* Cover group bins are read from the data file, by the bin names that the
  cover groups write there. ``get_coverage()`` returns 0 in this Verilator,
  so it is not used. A cover group of the plan that is missing from the data
  fails the target.

The target exits non-zero when a figure cannot be produced: a build that
fails, a data file that cannot be parsed, no RTL point in the data or a
missing cover group. A run that writes no data file (a case that stops on
``$fatal``) is named in the output. The target does not fail on a figure
below the goal.

3 Exclusions
============

No point is removed from the figures. The code below has no point in the
data because it is not part of the simulated build, and the reason is given
for each.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Code
     - Reason
   * - ASAP7 macro branch of the RAM wrappers
     - It is selected only for synthesis, where the wrapper instantiates the
       fakeram macros. Simulation elaborates the behavioural branch, so the
       macro branch is not compiled and has no point.
   * - Concurrent assertions
     - Verilator gives an assertion no line or branch point. The assertions
       run in every case with ``--assert`` and report through the test's
       FAIL count.

4 Cover points
==============

The cover groups are in ``dv/tb/tb_mme_cover.sv``, bound into
``tb_mme_top`` and compiled only into the coverage build. They sample what
the testbench sees at the ports: APB accesses, AXI traffic, the descriptors
that the block reads and the records and completions that it writes. The
session of a descriptor or a completion is found from the ring registers
that software wrote. A record is matched to its job by the record address of
the descriptor. The groups and their points are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Group
     - Sampled on
     - Points
   * - ``cg_job``
     - Every descriptor read whole
     - Valid or invalid, session (32), class (VoD, live), session × class,
       FAMILY (4), BD10, QUARTER_STOP, FAMILY × BD10 × QUARTER_STOP, work
       (search, averaged writeback, both)
   * - ``cg_rule``
     - Every validation rule a descriptor breaks
     - Each of the nine rules of section 5.3
   * - ``cg_frame``
     - Every valid descriptor
     - Width and height as one SB, under one SB, whole SBs or a partial last
       SB. Range zero, full or other. Coarse search with a single offset.
   * - ``cg_sb``
     - Every record header written
     - SB column and row as single, first, middle or last, their cross, a
       partial right and a partial bottom SB
   * - ``cg_entry``
     - Every partition entry written
     - Size (64, 32, 16, 8) × VALID, horizontal and vertical phase (8 each)
       crossed with FAMILY, odd phases without QUARTER_STOP and even phases
       with it, vector at the range limit in x and in y, interpolation
       window past the left, right, top or bottom frame edge
   * - ``cg_completion``
     - Every completion written
     - STATUS 0 to 6, RECORDS zero or not, their cross, class
   * - ``cg_state``
     - Every read of a session STATUS
     - STATE (4), ERROR in HALTED for codes 1 to 5
   * - ``cg_command``
     - Every CMD write
     - ABORT, RESET, RESUME, none or several, crossed with the STATE that
       software last read
   * - ``cg_apb``
     - Every APB access
     - Read or write × global, session or unmapped × PSLVERR, DOORBELL
       accepted and refused, RW-idle write accepted and refused
   * - ``cg_global``
     - CTRL writes and STATUS reads
     - ENABLE × QUIESCE, IDLE read as 0 and 1
   * - ``cg_irq``
     - Every rising edge of ``irq_o``
     - Session (32)
   * - ``cg_read``
     - First beat of every read burst, and every error beat
     - Client × RRESP, client × burst length (1, 2 to 15, 16), a burst
       that starts while another ID is in mid-burst
   * - ``cg_write``
     - Every write response
     - Client × BRESP
   * - ``cg_stall``
     - Every cycle
     - AR, AW and W held by the slave

The testbench drives PSTRB as 0xF in every access, so the refused partial
write of section 3.1 is not stimulated and has no point.

4.1 Points the testbench cannot see
-----------------------------------

Three items of the specification leave no trace at the ports or in memory,
so the testbench cannot sample them. Each needs a cover property in the RTL,
which ``make coverage`` reads from the data file as an RTL cover point.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Cover point the RTL must add
   * - Quantum end causes
     - In the scheduler, one ``cover property`` for each cause that ends a
       quantum (section 8.1): every granted SB accepted, session halted by
       a fault, ABORT, session reset, and the job out of SBs before the
       grant is used up. Also a grant under each rule of section 8.2.
   * - Partition eviction
     - In the reference cache, a grant that finds the session resident, a
       grant that takes a free partition and a grant that evicts the least
       recently used partition of another session.
   * - Ties
     - In coarse search, two offsets with equal CSAD. In the integer and
       fractional refinement, two vectors with equal J decided by C, by vy
       and by vx (section 6.5).

5 Results
=========

The figures below were measured with the targets of ``make coverage`` over
the unit tests and the 23 short top-level cases of ``make test``, on the
design as it stood before the shared-multiple interpolator, the two-copy
source slots, the per-session fault slots of the AXI port, the register
block's context RAM and the scheduler's visit rule were merged. They have
not been measured again since. Its unit
and case targets were started one or two at a time by hand, and its merge
and report steps were then run on their data. The whole target was run end
to end on one unit and one case only. The interpolator's unit
test stops with a missing response in the coverage build (section 5.3), so
its data file is missing and the interpolator is measured through the
top-level cases alone.

The following table gives the figures over ``rtl/``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Metric
     - Goal
     - Hit
     - Figure
   * - Source lines
     - 90%
     - 3,874 of 3,929
     - 98.6%
   * - Branches
     - 90%
     - 1,198 of 1,218
     - 98.4%
   * - Line blocks
     - none
     - 788 of 808
     - 97.5%
   * - Toggles
     - none
     - 134,607 of 144,432
     - 93.2%
   * - Cover group bins
     - every bin
     - 266 of 463
     - 57.5%
   * - RTL cover points
     - every point
     - none in the data
     -

Both goals for lines and branches are met. The cover point goal is not met.
On this machine, under the load of other builds, the coverage build of the
top took 11 minutes, the twelve unit runs 25 minutes one at a time and the
23 cases 43 minutes two at a time, so a cold ``make coverage`` takes about
an hour.

5.1 Code holes
--------------

Every unit meets the goal for lines and branches on its own, except the ones
named below. The line numbers of every missed block and branch arm are
printed by ``make coverage`` and annotated in ``build/cov/annotate`` for the
unit designers. A verifier does not read the RTL, so their reasons are not
given here. Toggle coverage has no goal. The top's own file holds only
connections, so it has toggle points and no line point.

The branch figure of the scheduler is exactly 90.0% (81 of 90 arms), and
the integer refinement has the lowest line figure (94.7%). The descriptor
engine (76.5%), the reference cache (79.3%), the registers (78.7%) and the
top's connections (79.6%) have the lowest toggle figures.

5.2 Cover point holes
---------------------

The cover points that were not hit fall into the groups below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Holes
     - Reason and the test that closes them
   * - Session × class (7 of 64 bins hit), interrupt raised (5 of 32
       sessions)
     - The short cases use few sessions and three live ones. Closed by the
       fair-sharing and isolation cases, which are not in the short list,
       or by a short case that rings every session once in each class.
   * - QUARTER_STOP in ``cg_job`` and ``cg_entry``, FAMILY × BD10 ×
       QUARTER_STOP (9 of 16 bins missing)
     - No short case sets QUARTER_STOP, and few cover every family at both
       depths. The acceptance case sets it but is a long case. A short case
       with one small job for each of the 16 modes closes them.
   * - Bilinear phases 1 to 7 in x and in y (14 bins)
     - The bilinear jobs of the short cases report phase 0 only. Closed by a
       bilinear job on a frame moved by a fractional offset.
   * - Validation rules for SRC_STRIDE, REF_STRIDE and AVG_STRIDE
     - ``bad_desc_after_valid`` adds 16 to SRC_STRIDE, which breaks the
       alignment rule and not the stride rule. A stride that is aligned but
       too small closes each.
   * - DECERR on reads and writes, EXOKAY on reads, SLVERR on the coarse
       and window reads (12 bins)
     - The memory model injects only SLVERR, on the address that a case
       names, and never returns EXOKAY. Closed by DECERR injections and an
       EXOKAY response option in the memory model.
   * - Read bursts of 16 beats, descriptor reads of one beat (6 bins)
     - Not required by the specification, which allows 1 to 16 beats. A
       descriptor is two beats.
   * - Commands crossed with state (22 of 31 bins)
     - Software reads STATE before few of its commands, so most commands are
       crossed with no known state. CMD with several bits or none set and a
       refused command are not stimulated. Closed by a register case that
       gives every command in every state and reads STATE first.
   * - APB reads of an empty session offset, writes of an unmapped address,
       refused RW-idle write
     - Not stimulated. A register access case closes them.
   * - ENABLE and QUIESCE both 0
     - No case writes CTRL = 0.
   * - Range zero, coarse search with a single offset
     - No short case uses RANGE_X = RANGE_Y = 0 or ranges below 4.
   * - SB rows and columns in the middle of the frame (3 bins)
     - Middle SB rows occur only in frames one SB wide. A frame of three by
       three SBs closes them.
   * - READ_ERROR and FLUSHED with RECORDS above 0
     - In the short cases no read fault came after a record of its job was
       written, and no flushed job had started a record. A read fault late
       in a long job closes them.
   * - BAD_DESCRIPTOR with RECORDS above 0, invalid 64×64 partition
     - Unreachable by the specification (RECORDS is 0 for an invalid
       descriptor, and the 64×64 partition always holds the first sample
       of its SB). These bins must be removed from the groups.

5.3 Interpolator unit test in the coverage build
------------------------------------------------

The interpolator's unit testbench passes in its normal build (13,983 blocks
checked in 7,921 cycles) but, built with the coverage options and run with
the same seed, it stops with ``FAIL lane 0 tag 1b51 missing at cycle
7919``. Coverage options must not change a
result, so either the testbench has a race that the instrumentation
exposes or the Verilator build differs. This is not yet explained.
