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

1.1 Scheduling rules
--------------------

Every grant of the scheduler is checked against a reference of section 8 of
``interface.rst``, ``dv/unit/sched/tb_mme_sched_ref.sv``. It watches the
scheduler's ports only and keeps its own cap buckets, deficits, VoD pointer
and visit, bandwidth buckets, rotation pointer and eligibility. For each
grant it computes the session, the rule and the number of SBs that are due,
and a grant that differs fails the run. A grant that is certainly due and
not offered within 64 cycles fails as well.

The scheduler unit testbench runs the reference in every scenario. Sixteen
random runs of 3,000 cycles each draw a new configuration, with every DEPTH
from 0 to 15, WEIGHT from 0 to 255, CAP 0 and 255, RATE and BW_DEPTH
including 0, and live sessions with and without tokens. They switch ENABLE,
QUIESCE, halts, residency and session resets in any cycle and end quanta
early with and without SBs searched. Every fourth run has live sessions
only, with small caps, so that rule 3 rotates among several sessions.

The top-level simulator binds the reference to the scheduler instance. The
short cases of ``make test`` and the fair-sharing cases run it with
``+sched_check``, and ``+sched_trace`` prints every grant and quantum end
with the state behind it. The acceptance and isolation cases run without
it.

The specification leaves the points in the following table open, and the
reference accepts every choice listed there.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Choices accepted
   * - Cycle of the decision
     - The state of any cycle from the end of the previous quantum to the
       offer, at most 16 cycles before the offer
   * - Own SBs in the cap bucket
     - CAP added before or after the 256 taken for each SB that a session
       searches under a token, so the bucket is held as a range
   * - Cycle of the bandwidth charge
     - Any cycle from the decision to 2 cycles after the handshake, so the
       bucket is held as a range
   * - Pointers after a global reset
     - The first visit and the first rule 3 grant may go to any eligible
       session
   * - End of a deficit
     - A VoD session loses its deficit in any cycle in which it has no SB,
       except while its own grant is offered or its quantum runs, including
       the cycle of the quantum end
   * - RATE of 0
     - No bucket is kept. A change of RATE within a run is not modelled.

A quantum cut by a session reset must leave its session with full cap and
bandwidth buckets and a deficit of 0 (section 9.4), whatever it searched.
Configuration registers are read in every cycle, so the timing of section
3.5 is not checked. The unit runs set them while reset is asserted.

2 Coverage goal
===============

The goal is the one of the requirements: 90% of the RTL's lines and of its
branches, every exclusion with a written reason, and every cover point of
section 4 hit. Toggle coverage is reported as well, without a goal.

``make coverage`` measures it. It builds every unit testbench and the
top-level simulator again with ``--coverage-line --coverage-toggle
--coverage-user`` in ``build/cov``, the top with the cover files of
``dv/tb/cover.f``, runs the same unit tests and the same short top-level
cases as ``make test``, ``COV_JOBS`` (default 2) at a time, and has each run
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

4.1 Points bound to unit ports
------------------------------

Some items of the specification leave no trace at the ports of the block or
in memory. Their cover groups are bound to the ports of the unit that sees
them, so no RTL body is edited and nothing is added to the shipped build.
The files are listed in ``dv/tb/cover.f`` and compiled only into the
coverage build of the top. The scheduler's ``granted_kind_q`` is the one
internal signal that is read. The groups are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 18 66

   * - Group
     - Bound to
     - Points
   * - ``cg_quantum``
     - ``mme_desc``
     - The cause that ended each quantum (section 8.1), decided from the
       grant, the end report and what the session met in between: every
       granted SB accepted, a session reset, an abort, a halt on a fault,
       or otherwise the job out of SBs. Each early cause also with no SB
       accepted. The granted count (1, 2 to 7, 8).
   * - ``cg_grant``
     - ``mme_sched``
     - Every grant by the rule of section 8.2 that made it (live with a
       cap token, VoD, live in rotation), crossed with the granted count
   * - ``cg_partition``
     - ``mme_refcache``
     - Every SB token leaving the reference cache, by the window partition
       that it carries: the session's own, one not held since reset, or one
       taken from another session (eviction), crossed with the partition.
       An eviction that took the least recently used partition. A partition
       whose session was reset counts as not held.
   * - ``cg_cache_wait``
     - ``mme_refcache``
     - A token held at the cache entry for 1 to 15 cycles and for more
   * - ``cg_abort``
     - ``mme_frac``
     - Every kill (ABORT, session reset or a fault) crossed with the state
       of the interpolator: idle, busy with the killed session, or busy with
       another session. The interpolator is busy while fractional search
       has requests without responses, and it is busy with the session of
       the oldest SB token that fractional search holds.
   * - ``cg_tie``
     - ``mme_result``
     - Ties that the order of section 6.5 has to break: two offsets with
       equal CSAD for the first and for the second coarse candidate
       (decided by dy or dx), two of the five candidates with equal J, and
       a partition whose best vector of the evaluated set has the same J
       as the next (decided by C, vy or vx), with the partition size

``cg_tie`` takes each searched SB as it enters the result writer and
computes its coarse ranking, its candidate ranking and every partition's
integer choice again from the planes in the testbench memory, by sections
6.1 to 6.6. LEFT and ABOVE come from this computation for the earlier SBs of
the job. Ties in the fractional steps are not sampled, because the monitor
does not interpolate.

5 Results
=========

The figures below were measured by one cold run of ``make coverage`` with
``COV_JOBS=3``, on the design with the per-quadrant refinement centers,
before the descriptor engine's fix for a job slot read that meets an
admission. All 12 unit runs and all 30 short top-level cases passed and
wrote their data files. The following table gives the figures
over ``rtl/``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Metric
     - Goal
     - Hit
     - Figure
   * - Source lines
     - 90%
     - 4,230 of 4,332
     - 97.6%
   * - Branches
     - 90%
     - 1,321 of 1,350
     - 97.9%
   * - Line blocks
     - none
     - 878 of 911
     - 96.4%
   * - Toggles
     - none
     - 125,834 of 137,052
     - 91.8%
   * - Cover group bins
     - every bin
     - 355 of 542
     - 65.5%

Both goals for lines and branches are met. The cover point goal is not met.
Of the 542 bins, 79 are in the groups bound to unit ports (section 4.1), and
65 of those were hit.

The run took 50 minutes of wall time on an 8-core machine shared with other
builds, three runs at a time, and an earlier run with two at a time took
82 minutes. ``make coverage`` therefore stays out of CI, whose budget of 20
minutes on eight cores leaves about 5 minutes beside ``make ci``. It is run
by hand before the figures of a landing are written.

On the design before the per-quadrant centers, ``cg_tie``'s own integer
choice for the 64×64 partition lay within 7/8 pel of the vector that the
block wrote for it in 444 of 446 SBs; the two others are in
``write_fault``, which injects errors on record writes. Its partition
choice still follows the two whole-SB centers of that design, so its
partition tie bins are sampled on that rule until it is brought to
section 6.6 of the specification.

5.1 Code holes
--------------

Every unit meets both goals on its own except the interpolator, whose
missed points (40 source lines and 10 branch arms) all lie in
``mme_interp_pkg.sv``. The line numbers of every missed block and branch
arm are printed by ``make coverage`` and annotated in
``build/cov/annotate`` for the unit designers. A verifier does not read the
RTL, so their reasons are not given here. Toggle coverage has no goal. The
top's own file holds only connections, so it has toggle points and no line
point.

The following table gives the units below 99% in lines or branches.

.. list-table::
   :header-rows: 1
   :widths: 22 18 18 42

   * - Unit
     - Lines
     - Branches
     - Missed lines
   * - Interpolator
     - 52.4%
     - 68.8%
     - ``mme_interp_pkg.sv`` 66, 67, 70, 171, 182, 186, 189, 196, 199,
       210, 212, 213
   * - Scheduler
     - 98.7%
     - 92.4%
     - ``mme_sched.sv`` 94, 95, 100, 452, 469, 523, 550,
       ``mme_sched_pick.sv`` 93
   * - Descriptor engine
     - 97.9%
     - 95.1%
     - ``mme_desc.sv`` 462, 467, 493, ``mme_desc_fetch.sv`` 140,
       ``mme_desc_issue.sv`` 64, 67, 70, 267
   * - Integer refinement
     - 95.7%
     - 99.0%
     - ``mme_intref.sv`` 78, 79, 250, 257, ``mme_intref_emit.sv`` 105,
       ``mme_intref_select.sv`` 242, 246, 249, 252
   * - Result writer
     - 98.8%
     - 97.7%
     - ``mme_result.sv`` 257, 298, ``mme_result_writer.sv`` 294, 308
   * - Coarse search
     - 98.7%
     - 99.4%
     - ``mme_coarse.sv`` 285, 667, 704, ``mme_coarse_scan.sv`` 545
   * - Reference cache
     - 98.9%
     - 99.3%
     - ``mme_refcache_fill.sv`` 359, ``mme_refcache_region.sv`` 62, 64, 66

The descriptor engine (77.9%), the top's connections (80.1%), the reference
cache (80.2%) and the registers (83.7%) have the lowest toggle figures.
The line numbers are those of the measured design.

5.2 Cover point holes
---------------------

The cover points that were not hit fall into the groups below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Holes
     - Reason and the test that closes them
   * - Session × class (56 of 64 bins missing), job in sessions 6 to 31,
       interrupt raised in sessions 6 to 31
     - The short cases use sessions 0 to 5 and few live ones. Closed by the
       fair-sharing and isolation cases, which are not in the short list,
       or by a short case that rings every session once in each class.
   * - One FAMILY × BD10 × QUARTER_STOP bin of the bilinear family
     - The short cases do not run that mode. A short case with one small
       job for each of the 16 modes closes it.
   * - Bilinear phases 3 and 4 in x, 3 and 5 in y (4 bins)
     - The bilinear jobs of the short cases do not report these phases.
       Closed by a bilinear job on a frame moved by a fractional offset.
   * - Validation rules for SRC_STRIDE, REF_STRIDE and AVG_STRIDE
     - ``bad_desc_after_valid`` adds 16 to SRC_STRIDE, which breaks the
       alignment rule and not the stride rule. A stride that is aligned but
       too small closes each.
   * - DECERR on reads and writes, EXOKAY on reads, SLVERR on the coarse
       and window reads (15 bins)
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
   * - Reads of an empty offset in the global and the session blocks,
       a write of an unmapped address, a refused RW-idle write
     - Not stimulated. A register access case closes them.
   * - Reads and writes of an unmapped address without PSLVERR (2 bins)
     - Unreachable, because section 3.1 answers every access of an address
       without a register with PSLVERR. These bins must be removed from
       the group.
   * - ENABLE and QUIESCE both 0
     - No case writes CTRL = 0.
   * - SB rows in the middle of the frame (3 bins)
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
   * - Quantum ended by ABORT or by a session reset, also with no SB
       accepted (4 bins)
     - No quantum of the short cases was cut short by an ABORT or a session
       reset. Closed by a VoD session with WEIGHT 4 and a job of 16 SBs
       that is aborted, and in a second run reset, a few hundred cycles
       after the first source read of one of its quanta.
   * - Quantum ended by the job running out of SBs (2 bins)
     - Section 8.2 bounds a grant by the SBs left in the job, so a job can
       only lose SBs within a quantum through a kill, which is classed as
       an abort, a reset or a fault. No test is known that reaches it. The
       bins are kept because section 8.1 names the cause.
   * - Grant under a live cap token of 8 SBs
     - No grant of 8 SBs went to a live session with a cap token in the
       short cases. It needs a cap bucket of 8 whole SBs (DEPTH 8) and a
       job with 8 SBs left, which a short live case with these settings
       closes.
   * - Eviction of partitions 0 and 1
     - Evictions in the short cases took partitions 2 and 3 only. Closed by
       a case with six sessions that search in turn, so that every
       partition is taken from another session.
   * - ABORT while the interpolator is busy with the aborted session
     - At every ABORT of the short cases the interpolator was idle or busy
       with another session. Closed by an ABORT written in the middle of a
       long job of a session that searches alone, so that fractional
       search is busy with its SBs for most of the job.
   * - Session reset while the interpolator is idle or busy with another
       session, fault while it is busy with another session
     - Every session reset of the short cases met the interpolator busy
       with that session. Closed by a reset of one session while another
       session searches, and by a reset while the engine is quiesced with
       a job of the session admitted.
   * - Two of the five candidates with equal J and equal C, decided by vy
     - Candidate ties of the short cases were decided by C or by vx only.
       Closed by a frame pair on which two candidates of the same cost
       class that differ in vy have the same SAD.

5.3 Interpolator unit test in the coverage build
------------------------------------------------

The interpolator's unit testbench used to stop in the coverage build with a
missing response in the last cycles of its drain. The cause was in the
testbench. Its drain set both lanes idle at the same falling edge at which
the last loop had driven a request, so that request never reached a rising
edge, but it stayed in the expected queue. The test failed whenever the
random stream issued a request in that last cycle. The same seed gives a
different stream in the normal and in the coverage build, so with seed 1
only the coverage build failed. The normal build failed in the same way with seeds 2
and 3. The drain now waits one clock before it sets the lanes idle. The
test passes with seeds 1 to 4 in the normal build and with seed 1 in the
coverage build.
