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
per-session windows, random latency, reordering, interleaving, backpressure,
SLVERR and DECERR injection and an option that answers EXOKAY in place of
OKAY, and compares memory with the model after every case.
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
only, with small caps, so that rule 3 rotates among several sessions. Eight
more runs of the same kind also write one scheduling field of a random
session (WEIGHT, RATE, BW_DEPTH, CAP, DEPTH or PRIORITY) in about one cycle
of 25 while sessions run. The bounds of section 8.6 are given for a
configuration that does not change, so the testbench does not check them in
these eight runs, and the reference checks every grant.

The top-level simulator binds the reference to ``mme_top``
(``dv/tb/tb_mme_sched_check.sv``), where it watches the scheduler's ports.
It takes CLASS, PRIORITY, WEIGHT, CAP, DEPTH, RATE and BW_DEPTH of every
session from the reset values of section 3.4 of ``interface.rst`` and from
the APB writes at the top's ports, each in the cycle after PREADY completes
it without PSLVERR. CTRL is read from the register file. In the unit
testbench the scheduler's configuration inputs take the place of the
writes. The short cases of ``make test`` and the fair-sharing cases run the
reference with ``+sched_check``, and ``+sched_trace`` prints every grant,
quantum end and configuration change with the state behind it. The
acceptance and isolation cases run without it.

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
   * - Configuration written during a run
     - Each decision cycle reads the values written before it. From a write
       to 2 cycles after the next grant the buckets are filled and capped
       with any value written since the grant before, so they are held as a
       range. A grant that starts a visit is sized and sets its deficit with
       one WEIGHT, that of the newest decision cycle whose size it matches.
   * - Live grant that fits the token rule and the rotation
     - Both. The grant's SBs are taken from the low bound of the cap bucket
       only, and the rotation pointer may then stand anywhere.
   * - RATE of 0
     - No bucket is kept. When RATE is set again after a grant went to the
       session while it was 0, the bucket may hold any level up to BW_DEPTH,
       because section 8.5 gives none.

A quantum cut by a session reset must leave its session with full cap and
bandwidth buckets and a deficit of 0 (section 9.4), whatever it searched.
A write that completes in the cycle of a handshake is taken as written
after that grant. The reference counts the grants that match only a
decision cycle before the last write, which the first row of the table
allows.

1.2 Region codes of the search passes
-------------------------------------

Integer refinement gives a vector found by a quadrant pass code B and a
vector found by a block pass the code of its own pass, K0 or K1, without
decoding either, because such a vector always lies outside the squares
scanned before it (``architecture.rst`` section 11.5.3). The integer
refinement unit testbench holds this as a check in every run. Its model
records the pass that took each partition's result and the differences
K − A, K − Bq and K1 − K0 of every block. For each result that a block pass
took, it decodes the code from those differences and the step of the vector
from its center, and the run fails unless both the decoded code and the code
at the unit's output equal the code of the pass. For each result that a
quadrant pass took, it takes the offset of the vector from A in its own
model, and the run fails unless the vector lies outside the square of A and
the code at the unit's output is B. The run prints the number of winners
checked of each kind and fails when either is zero.

1.3 Checks across units
-----------------------

The fault and completion path rests on premises that span units
(``architecture.rst`` section 8). The top-level simulator checks them with a
module bound to ``mme_top`` (``dv/tb/tb_mme_cross_check.sv``) in every build
and every case. The module watches nets of ``mme_top``, and the few internal
signals of the descriptor engine and the result writer that it needs are
named once each in its bind statement, so a renamed signal is a one-line
change there. A failed assertion prints ``cross check`` with its name and the
cycle counted from reset, and fails the run. The checks are given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 27 45 28

   * - Check
     - Rule
     - Signals
   * - ``a_cross_fault_register``
     - While the descriptor engine's fault register holds a fault,
       ``fault_ready`` is high only in a cycle in which the engine acts on
       that fault. The result writer ends a job-end hold once ``fault_ready``
       rises.
     - ``fault_ready``, and ``fault_valid_q``, ``fault_q`` and
       ``fault_fire`` of ``mme_desc``
   * - ``a_cross_writes_answered``
     - Every record write of the result writer and every averaged-plane write
       of the source unit has its write response by the cycle in which its
       job's completion is issued (``job_done_valid``), and after that the
       job has one more result write, the completion write, and no averaged
       write. The AXI port marks a write fault as the completion write's own
       on this rule.
     - Requests and responses of both write clients, matched by tag and
       counted per session and job sequence number, and ``job_done``
   * - ``a_cross_read_fault_order``
     - No read fault of a job is taken by the descriptor engine
       (``fault_valid`` and ``fault_ready``) in or after the cycle in which
       the job's completion was issued. The engine drops such a fault.
     - ``fault``, ``fault_valid``, ``fault_ready`` and ``job_done``
   * - Job-end hold, measured
     - Counts, for each job-end token, the cycles in which only the fault
       hold of its session keeps it at the result writer, and prints
       ``job-end hold max N cycles (session s, job q)`` at the end of the
       run.
     - ``tok_state_q`` against ``TokEndWait``, ``end_wait_q`` against
       ``EndWaitCycles``, ``pending``, ``cpl_base_ok_q``, ``end_silent`` and
       ``fault_hold`` of ``mme_result``
   * - ``a_cross_hold_exit``
     - A job-end leaves the wait that the hold measure sees in exactly the
       cycle after one in which its wait count is full, its writes are
       answered and its completion base is read while its session resets or
       ``fault_hold`` is low, and stays in the wait otherwise.
     - The signals of the hold measure
   * - ``a_cross_hold_seen``
     - Every completion (``job_done_valid``) follows a cycle in which the
       hold measure saw its job-end leave the wait for the completion. Each
       run prints ``job-end waits: N seen, S ended silently, K of M
       completions after a seen release``, or ``job-end waits: none seen, no
       completion issued``, and prints FAIL when K is less than M.
     - The signals of the hold measure and ``job_done``
   * - ``a_cross_hold_bound``
     - A job-end hold is no longer than the bound of ``architecture.rst``
       section 8.4.1, taken from the first cycle of the job-end's wait, with
       the CMD writes counted from two cycles before that cycle and the
       waiting commands in it. A hold is not checked when an ABORT or RESUME
       of the job-end's session is written in that span or waits during the
       wait, and each run prints how many holds it checked and how many it
       did not.
     - The signals of the hold measure, ``cmd_valid`` and ``cmd`` of
       ``mme_top``, and ``park_count_q`` of ``mme_desc``
   * - Longest checked hold, measured
     - Prints ``job-end hold longest checked: N cycles (session s, job q),
       bound 185 + 4 x c + p = B, ratio R`` for the longest hold that
       ``a_cross_hold_bound`` checked, with its own c and p. With
       ``+hold_min=N`` a run whose longest checked hold is shorter than N
       cycles prints FAIL. ``+hold_report=N`` prints every checked hold of at
       least N cycles as it ends, and ``+fault_trace`` prints every fault
       taken into the engine's register, every command and every hold cycle
       with the number of sessions whose fault the AXI port holds.
     - The signals of ``a_cross_hold_bound``, ``fault_valid``,
       ``fault_ready``, ``fault`` and ``fault_pending``
   * - Command wait, measured
     - Follows each session's queue of waiting ABORT and RESUME commands
       and prints ``command wait max N cycles (session s, ABORT)`` with the
       kind of the longest wait, and ``command put back max N cycles after
       the last fault (session s)``.
     - ``park_count_q``, ``park_count_d``, ``park_resume_q``,
       ``park_resume_d``, ``inject``, ``inject_session`` and ``fault_wait``
       of ``mme_desc``, and ``fault_pending``
   * - ABORT put back, counted
     - Counts the waiting commands that leave the queue by being put back,
       by kind, prints ``commands put back: N ABORT, M RESUME`` and, after a
       put-back ABORT, ``ABORT put back max N cycles after the last fault
       (session s)``. Each put-back ABORT is printed with its cycle as well.
       A run given ``+abort_put_back`` prints FAIL when no ABORT was put
       back. The Makefile gives it to the cases of ``PUT_BACK_CHECK``.
     - The signals of the command wait measure
   * - Fetch wait, measured
     - Counts, for each session, the run of cycles in which a fault of the
       session alone keeps its descriptor fetch back, and prints ``fetch
       wait max N cycles (session s, job q)``, where q is the job the fetch
       would admit.
     - ``sess_q``, ``tail_i``, ``quiesce_i``, ``park_count_q`` and
       ``fault_wait`` of ``mme_desc``, and ``fault_pending``
   * - ``a_cross_fetch_terms``
     - The testbench's copy of the engine's fetch condition, with the fault
       terms, equals ``need_fetch`` of ``mme_desc`` in every cycle, so the
       fetch wait is counted on the engine's own condition.
     - The signals of the fetch wait and ``need_fetch``

The hold measure, ``a_cross_hold_bound`` and the two checks after it find
the job-end's wait by the result writer's own state name and wait count, so
a renumbered state is followed by them. The two checks fail a run whose
measure would see a wrong wait, and a case with no fault hold then still
shows that the measure saw every job-end. They print FAIL and let the
simulation go on, so that the other assertions still fire on their
deliberate bugs.

A write response in the cycle of the completion counts as in time, because
the AXI port marks a write fault from the completions issued before that
cycle. ``a_cross_ledger`` fails a run when a write response matches no
counted request, so that a lost count cannot hide an unanswered write. A hold cycle is one in which the token has passed its three wait
cycles, every write of its job has its response, its completion base has
been read and its session is not resetting, while ``fault_hold`` is high.
That hold lasts while the AXI port reports a fault of the session as pending
and then until ``fault_ready`` is high, so a cycle in which the engine's
register holds a fault of another session counts as well.

A waiting command's wait runs from the cycle in which it would have taken
effect to the cycle in which it does. That is the cycle after it is put back
into the command register, or for an ABORT the cycle of the fault it is
taken with (``architecture.rst`` section 8.2). A wait also ends when the
engine removes the command without effect or a RESET empties the queue, and
a command still waiting when the run ends counts with its wait so far. The
testbench follows the queue from the engine's count and first kind, so a
command that merges with the one before it has no wait of its own, and a
RESUME cancelled by the ABORT behind it is not counted. The put-back figure
counts the cycles from the first cycle in which neither the AXI port nor the
engine's fault register holds a fault of the session to the cycle in which
the put-back command takes effect. The result writer's hold of the session
does not end before that first cycle, so a put-back ABORT widens the race of
rule R7 by at most this figure. A fetch wait cycle is one in which the
session is RUNNING, not quiesced, has no invalid descriptor, has a
descriptor to fetch, no waiting command and room in its job window, while
``fault_pending`` or ``fault_wait`` of its session is high. No bound of
either wait has been derived, so neither is checked against one
(``known_issues.rst`` section 3.3).

Each run also prints how many completions, result writes, averaged writes
and read faults the checks saw. Gate-level builds define ``MME_GATE_LEVEL``
and leave the module unbound, because a unit netlist does not keep the
internal names, so none of these checks runs in ``make gl-top``.

2 Coverage goal
===============

The goal is the one of the requirements: 90% of the RTL's lines and of its
branches, every exclusion with a written reason, and every cover point of
section 4 hit. Toggle coverage is reported as well, without a goal.

Coverage is measured on the simulators of ``make test`` itself, so the suite
runs once. Every unit testbench is built with ``--coverage-line
--coverage-toggle --coverage-user``, and the top-level simulator with
``--coverage-line --coverage-user`` and the cover files of
``dv/tb/cover.f``. Each simulation writes its own data file to
``build/cov/data/<test>.dat``, which ``make test`` empties first.

The toggle figures come from the unit testbenches, which together
instantiate every unit but the top's connections. Toggle points in the top
made its cases about 20 times slower (``smoke`` took 48.6 s of CPU time
instead of 2.2 s), and 83% of the time went to the interpolator's filter
lines, where every intermediate sum is then kept and compared on every
clock.

``make coverage-report`` checks that every simulation of the suite left its
file, merges them with ``verilator_coverage`` into ``build/cov/merged.dat``
and ``merged.info``, annotates the sources in ``build/cov/annotate`` and runs
``dv/tb/cov_report.py``, whose output is kept in ``build/cov/report.txt``.
``make ci`` runs it after ``make test``, and ``make coverage`` runs both by
hand. A long case run after ``make test`` (``make accept``, ``fairness`` or
``isolation``) adds its own data file, which the next report includes.
``COVERAGE=0`` builds the simulators without coverage, in ``build/top-plain``
for the top, and the mutant runs use it because no row reads coverage.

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
* The files of section 3 are left out.
* ``--coverage-expr`` is available in Verilator 5.052 but is not used.
* Cover group bins are read from the data file, by the bin names that the
  cover groups write there. ``get_coverage()`` returns 0 in this Verilator,
  so it is not used.

A bin that ``make test`` does not hit is accounted for when a row of the
table in section 5.2 names it. A row names bins by the names that the report
prints, written as literals such as ``cg_job.cp_session.session[1*]``, in
which ``*`` stands for any text. The row gives the long run that hits them
or, for a hole that no test reaches yet, the test that would close it. Open holes are listed in
``known_issues.rst`` as well. A bin that the specification makes unreachable
is removed from its group (section 4.2) and is not listed. A row whose bins
are all hit is printed, so that it can be removed.

``make coverage-report`` fails when any of the following holds.

* A simulation of ``make test`` left no data file. A case that stops on
  ``$fatal`` writes none.
* A line of the data cannot be parsed, or the data holds no RTL point.
* An exclusion of section 3 matches no point.
* A cover group of section 4 has no data.
* Lines or branches of ``rtl/`` are below 90%. Each unit's figure is
  printed, and a unit below the goal on its own does not fail the target.
* A bin is not hit and no row of section 5.2 names it.

3 Exclusions
============

The exclusions below are applied by ``dv/tb/cov_report.py``, which prints
the number of points that each removes. The following table gives the
reason for each.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Code
     - Reason
   * - ``rtl/interp/mme_interp_pkg.sv``, every line and branch point
     - The package holds constants, types and the three functions
       (``tap_of``, ``make_select``, ``make_select_table``) that compute the
       constant ``SelectTable``. Verilator calls them while it elaborates
       the parameter, and no simulation calls them, so their 17 points stay
       at 0 in every run. The table that they compute is checked through the
       interpolator's outputs, against the testbench's own taps, by
       ``test-interp``.
       A function added to the package for use at run time would fall under
       this exclusion, so it belongs in a module.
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
``tb_mme_top`` and compiled into its coverage build (section 2). They sample what
the testbench sees at the ports: APB accesses, AXI traffic, the descriptors
that the block reads and the records and completions that it writes. The
session of a descriptor or a completion is found from the ring registers
that software wrote. A record is matched to its job by the record address of
the descriptor, at a stride of 768 bytes, or of 1,408 bytes when bit 6 of
descriptor word 0 (RECT) is set. A completion is matched to its job by the
ring slot of its INDEX. The groups and their points are listed in the
following table.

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
     - STATUS 0 to 6, RECORDS zero or not, their pairs, class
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
     - Client × RRESP, client × burst length (1, 2 to 15), a burst that
       starts while another ID is in mid-burst
   * - ``cg_write``
     - Every write response
     - Client × BRESP
   * - ``cg_stall``
     - Every cycle
     - AR, AW and W held by the slave
   * - ``cg_rect_entry``
     - Every rectangle entry of a RECT record written
     - Group (64×32, 32×64, 32×16, 16×32, 16×8, 8×16) × VALID
   * - ``cg_rect_record``
     - Every RECT record, at its first error response or once all 44
       beats are answered, and every completion of a RECT job with RECORDS
       above 0 and a STATUS other than OK
     - The record inside one 4 KiB page or across a boundary, each written
       whole or with an error response. The STATUS of the faulted job
       (WINDOW_FAULT, READ_ERROR, WRITE_ERROR, ABORTED).

The testbench drives PSTRB as 0xF in every access, so the refused partial
write of section 3.1 is not stimulated and has no point. A cross whose bins
include a pair that the specification rules out is written as a coverpoint
with one bin for each reachable pair, because this Verilator ignores
``binsof``. Section 4.2 lists the pairs left out.

4.1 Points bound to unit ports
------------------------------

Some items of the specification leave no trace at the ports of the block or
in memory. Their cover groups are bound to the ports of the unit that sees
them, so no RTL body is edited and nothing is added to the shipped build.
The files are listed in ``dv/tb/cover.f`` and compiled only into the
coverage build of the top, which ``make test`` runs. The scheduler's ``granted_kind_q`` is the one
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
       granted SB accepted, a session reset, an abort or a halt on a fault.
       Each early cause also with no SB accepted. The granted count (1, 2
       to 7, 8). An early end with none of these causes has no bin and is
       printed.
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
     - Ties that the order of section 6.5 has to break. Two offsets with
       equal CSAD for the first and for the second coarse candidate, two
       with equal QSAD for a quadrant candidate, and two with equal BSAD
       for K0 and for K1 of a block inside the averaged frame (decided by
       dy or dx). A block outside the averaged frame, whose centers come
       from raster order. Two of the five candidates with equal 64×64 J
       for center A, and two of the six with equal 32×32 J for a quadrant
       center. A partition whose best vector of its evaluated set has the
       same J as the next, with the partition size, and a 16×16 or 8×8
       partition where one of those two vectors lies only in a block
       square. A fractional step whose best vector has the same J as the
       next, with the step (half, quarter, eighth). These five are decided
       by C, vy or vx. A 16×16 or 8×8 partition whose chosen vector lies
       in a block square and also in the square of A, in the square of Bq
       but not of A, or in both block squares of its block.
   * - ``cg_rect``
     - ``mme_result``
     - For each rectangle group, the candidate item of section 6.7 that
       offers the reported vector: the rectangle's own integer result, a
       neighbour that its parent keeps at step 4, 2 or 1, or, for the four
       larger groups, a child's final vector. A child's vector that another
       item offers as well. A rectangle whose best vector of its evaluated
       set has the same J as the next, and a rectangle whose best candidate
       has the same J as the next distinct one, each decided by C, vy or vx.
   * - ``cg_rect_flight``
     - ``mme_result``
     - As a searched SB token leaves coarse search, a RECT token of another
       session between coarse search and the result writer (for a RECT
       token), and the token just ahead of it from another session with
       RECT clear (for a RECT token) or set (for a token with RECT clear)

``cg_tie`` takes each searched SB as it enters the result writer and
computes it again from the planes in the testbench memory. It computes the
coarse ranking, the quadrant candidates, the block sums and the block
centers K0 and K1 of section 6.3, center A and the four quadrant centers,
every partition's integer choice over its evaluated set of section 6.6, and
the fractional steps of section 6.7 with the interpolation of section 6.8.
LEFT and ABOVE come from this computation for the earlier SBs of the job.
Ties are found between the chosen vector and the next in the order, and in
the rankings between neighbours in the order.

For a RECT job the monitor also computes every rectangle. Its integer choice
is taken over the evaluated set of its parent with the sum of its two
children's SADs. Its fractional candidates are built as section 6.7 gives
them: its integer result, every neighbour that the parent keeps at each of
its steps with the SAD of the rectangle's own 8×8 blocks, and, for 64×32,
32×64, 32×16 and 16×32, the final vector of each valid child whose integer
result lies in the square of A, or in the square of Bq for a 32×16 or
16×32 rectangle. A child's vector is interpolated again over the whole
rectangle. The item of the reported vector is decided from these candidates
and not from its phase, because a child's final vector can have any phase.
A vector that a child and another item both offer has the same J from
either, and the record cannot tell which one the design took, so it is
sampled in ``cp_shared`` alone and in no item bin.

The block centers never reach memory, and two offsets that tie for the
first place of a block give the same evaluated set in either order. The
monitor therefore also reads the top's nets between coarse search and
integer refinement (``coarse_tok_valid``, ``coarse_tok_ready``,
``coarse_tok`` and ``coarse_blocks``) and keeps K0 and K1 of every SB that
coarse search hands on. ``cg_rect_flight`` reads the same nets to follow
each searched SB token from coarse search to the result writer.

The computed record of each SB, 1,408 bytes for a RECT job, is compared
with memory at the end of the run, one 32-byte beat at a time. The record
area is read as the token enters the result writer, before any of its beats
can be written, so a beat that still holds that content was not written. A beat that was written and
differs from the computation prints a FAIL line with the SB, the centers of
the computation and of the token, and every partition that differs, so the
case fails. Block centers from coarse search that differ from the
computation, or that were not seen for the SB, fail the case in the same
way, with a line for each block that differs. The ties of an SB are held
until then and sampled only when its whole record and its block centers
equal the computation. An SB whose record the firewall refused, a write
error cut short or a kill stopped therefore adds no bin. The monitor prints
how many SBs it computed, how many equal their record, how many differ and
how many records were not written in full.

The bins of the block rule are reached by the short cases in the following
table, run one at a time on the coverage build with seed 1
(``make test-top-<case>``). Every one of the six cases passed, and each of
the 92 SBs that the monitor computed in them equalled its record and its
block centers.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bins
     - Short cases that reach them
   * - ``cp_block_first.by_dy``, ``cp_block_second.by_dy``
     - ``quad_ties``, ``candidate_ties_vy``, ``quad_motion``
   * - ``cp_block_first.by_dx``, ``cp_block_second.by_dx``
     - ``quad_ties``, ``candidate_ties_vy``, ``uniform_motion``,
       ``quad_motion``, ``small_range_quarter_stop``
   * - ``cp_block_outside.raster``
     - ``smoke``, ``quad_ties``, ``small_range_quarter_stop``
   * - ``cp_block_partition.by_cost``
     - ``quad_ties``
   * - ``cp_block_partition.by_vy``
     - ``quad_ties``, ``candidate_ties_vy``, ``quad_motion``
   * - ``cp_block_partition.by_vx``
     - ``quad_motion``
   * - ``cp_block_same.with_a``
     - ``quad_ties``, ``candidate_ties_vy``, ``uniform_motion``,
       ``quad_motion``, ``small_range_quarter_stop``
   * - ``cp_block_same.with_b``
     - ``quad_ties``, ``candidate_ties_vy``, ``quad_motion``
   * - ``cp_block_same.k0_and_k1``
     - ``small_range_quarter_stop`` (RANGE_X and RANGE_Y below 4)

The six RECT cases of section 5.18 were run one at a time with seed 1 on the
coverage build (``make test-top-<case>``), and every one passed. Of the 102
SBs that the monitor computed in them, 99 equalled their records, and the
other 3 were the faulted records of ``rect_write_fault``, which were not
written in full. Every bin of ``cg_rect``, ``cg_rect_entry`` and
``cg_rect_flight`` and seven of the eight bins of ``cg_rect_record`` were
hit. The bins not named in the following table were hit by all six cases.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bins
     - Short cases that reach them
   * - ``cg_rect`` ``cp_item.b64x32_half``, ``cp_item.b64x32_quarter``,
       ``cp_item.b16x32_quarter``, ``cp_item.b8x16_quarter``
     - All but ``rect_bw_depth``
   * - ``cg_rect`` ``cp_item.b64x32_eighth``
     - All but ``rect_ranges``
   * - ``cg_rect`` ``cp_item.b16x32_half``
     - All but ``rect_edges``
   * - ``cg_rect`` ``cp_item.b32x64_quarter``
     - ``rect_mixed``, ``rect_ranges``, ``rect_abort_reset``
   * - ``cg_rect`` ``cp_integer.by_cost``
     - All but ``rect_bw_depth``
   * - ``cg_rect`` ``cp_integer.by_vx``
     - ``rect_mixed``, ``rect_edges``, ``rect_write_fault``,
       ``rect_abort_reset``
   * - ``cg_rect`` ``cp_fraction.by_cost``
     - ``rect_mixed``, ``rect_edges``, ``rect_ranges``, ``rect_abort_reset``
   * - ``cg_rect_entry`` invalid entries of every group
     - ``rect_edges``, ``rect_ranges``
   * - ``cg_rect_flight`` ``two_sessions``
     - ``rect_mixed``, ``rect_write_fault``, ``rect_abort_reset``
   * - ``cg_rect_flight`` ``rect_behind_clear`` and ``clear_behind_rect``
     - ``rect_mixed``, ``rect_bw_depth``
   * - ``cg_rect_record`` ``crossing_okay``
     - ``rect_mixed``, ``rect_edges``, ``rect_ranges``, ``rect_write_fault``
   * - ``cg_rect_record`` ``inside_error``, ``crossing_error``,
       ``window_fault`` and ``write_error``
     - ``rect_write_fault``
   * - ``cg_rect_record`` ``aborted``
     - ``rect_abort_reset``

4.2 Bins left out
-----------------

The pairs below are ruled out by the specification, so the cover groups
have no bin for them. The following table gives the reason for each.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Group
     - Pair left out
     - Reason
   * - ``cg_completion``
     - BAD_DESCRIPTOR with RECORDS above 0
     - A job of an invalid descriptor has no SB and completes with
       RECORDS = 0 (``interface.rst`` section 5.3).
   * - ``cg_entry``
     - Invalid 64×64 partition
     - The 64×64 partition holds sample (64 sx, 64 sy), which lies inside
       the frame for every SB of the frame (section 5.4 and 6.1).
   * - ``cg_apb``
     - Read or write of an unmapped address without PSLVERR
     - Every access to an address that no register occupies is refused
       (section 3.1).
   * - ``cg_apb``
     - Read of a global register with PSLVERR
     - Every offset of 0x00 to 0x1C holds a register, and no read of a
       register is refused (sections 3.1 and 3.3).
   * - ``cg_read``
     - Descriptor burst of 1 or of 16 beats
     - A descriptor is fetched as one burst of 2 beats (section 7.3).
   * - ``cg_read``
     - Source burst of 16 beats
     - A source burst holds one row of at most 64 samples from a column
       that is a multiple of 64, which is at most 128 bytes from a 32-byte
       boundary, so at most 4 beats (sections 5.2 and 7.3).
   * - ``cg_read``
     - Window fill or averaged reference burst of 16 beats, and so the
       burst length of 16 of any client
     - Both transfers may be split in any way that section 7.1 allows
       (section 7.3), and no rule calls for 16 beats. An averaged reference
       row spans at most 48 averaged samples, which is at most 4 beats, so
       a burst of 16 beats would have to join rows that lie back to back in
       memory. A window fill of 16 beats needs 512 bytes of one row or rows
       back to back. The specification requires neither, so no case written
       from it can force one. ``live_full_grant_wide_rows`` offers both
       layouts, 10-bit rows of 512 samples and rows without a gap, and the
       block issued no burst of 16 beats in it, in any other short case or
       in ``make accept`` (10-bit rows of 640 samples at full range). The
       monitor prints such a burst if it sees one.
   * - ``cg_rect``
     - A child's vector reported by a 16×8 or 8×16 rectangle
     - These rectangles take items 1 and 2 only (section 6.7).
   * - ``cg_quantum``
     - Quantum ended by its job running out of SBs, also with no SB
       accepted
     - A grant is bounded by the SBs left in its job (section 8.2), and a
       job loses SBs only by acceptance or by a kill, which comes from a
       fault, an abort or a session reset and is classed as such. The
       monitor prints such an end if it ever sees one.

5 Results
=========

The figures below were measured by ``make coverage-report`` in a ``.ci/run``
on a clean clone of the RTL and testbench of commit ``63c8bb6``, before the
fault order changes of ``architecture.rst`` section 8, after its ``make
test`` (run with ``JOBS=4``) passed all 67 runs: 12 unit testbenches, the
fractional search against the interpolator RTL, the model self-test and the
53 short top-level cases. The later ``.ci/run`` of the RTL and testbench
of commit ``b0547ec``, with 57 short cases, gave 98.7% of lines, 99.0% of
branches, 88.6% of toggles and every bin. The ``.ci/run`` of commit
``7225387``, with 64 short cases, gave 98.7% of lines (4,761 of 4,823), 97.2% of line blocks, 99.0% of
branches (1,430 of 1,444), 89.0% of toggles and 551 of 551 cover bins. The
figures per unit of those two runs are not given here. The figures of this
build are in ``known_issues.rst`` section 2. The following table gives the
figures over ``rtl/`` of the run on commit ``63c8bb6``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Metric
     - Goal
     - Hit
     - Figure
   * - Source lines
     - 90%
     - 4,712 of 4,772
     - 98.7%
   * - Branches
     - 90%
     - 1,408 of 1,420
     - 99.2%
   * - Line blocks
     - none
     - 990 of 1,016
     - 97.4%
   * - Toggles, unit testbenches
     - none
     - 125,887 of 141,862
     - 88.7%
   * - Cover group bins
     - every bin
     - 551 of 551
     - 100.0%

Both goals for lines and branches are met, by every unit on its own as
well. Every cover bin is hit, with the three read burst bins of 16 beats
removed (section 4.2). The figures are those of ``make test`` with the
block center rule in the RTL and the cases of section 5.8 other than
``refill_wait_behind_aborts``.

The following table gives each unit's figures.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Unit
     - Lines
     - Branches
     - Toggles
   * - ``axi_port``
     - 100.0%
     - 100.0%
     - 78.6%
   * - ``coarse``
     - 99.4%
     - 100.0%
     - 86.2%
   * - ``common``
     - 100.0%
     - 100.0%
     - 93.7%
   * - ``desc``
     - 97.9%
     - 96.0%
     - 59.6%
   * - ``frac``
     - 99.2%
     - 100.0%
     - 97.8%
   * - ``interp``
     - 100.0%
     - 100.0%
     - 91.3%
   * - ``intref``
     - 95.7%
     - 99.0%
     - 97.4%
   * - ``refcache``
     - 98.9%
     - 99.3%
     - 77.6%
   * - ``regs``
     - 99.6%
     - 100.0%
     - 64.0%
   * - ``result``
     - 98.8%
     - 97.7%
     - 79.3%
   * - ``sched``
     - 100.0%
     - 97.9%
     - 99.6%
   * - ``source``
     - 99.5%
     - 100.0%
     - 92.3%

The top's own file holds only connections, so it has no line point, and it
has no toggle point because the top is built without toggle coverage.

5.1 Run time
------------

Coverage costs ``make test`` a longer build and a slower run, and nothing
else. The following table gives the wall time of ``make test`` with
``JOBS=2 TEST_JOBS=2`` on an 8-core machine shared with other builds (load
average 8 to 18). The run without coverage was taken on the design of the
previous landing, with 30 short cases, and the one with toggle coverage
everywhere was stopped in its short cases. ``test-frac_interp`` is not
included.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Build
     - Wall time
     - Top build
     - ``smoke`` run, CPU
   * - No coverage
     - 16 min 15 s
     - 242 s
     - 2.2 s
   * - Line, toggle and user coverage everywhere (stopped)
     - over 56 min
     - 1,359 s
     - 48.6 s
   * - Line and user coverage, toggle in unit testbenches
     - 18 min 22 s
     - 250 s
     - 3.2 s

``make coverage-report`` takes about 8 s. ``test-frac_interp`` took
8 min 33 s without coverage and 8 min 12 s with line and user coverage in
runs of its own (build and run), and over 24 min with toggle coverage, when
it was stopped.

5.2 Cover point holes
---------------------

``make coverage-report`` reads the bins that ``make test`` does not hit
from this section (section 2), and fails on a hole that it does not name.
``make test`` hits every bin of the plan, so no hole is named here.
``rect_late_read_fault`` hits the bin read_error of cp_faulted in cg_rect_record, a
RECT job that takes a read fault after it has started records, which was
the last hole of the rectangle groups. ``open_quantum_kill`` hits the two
early quantum ends of ``cg_quantum`` (ABORT and session reset before the
first SB is accepted), and ``reset_own_sb_in_interp`` hits a session reset
that meets the interpolator busy with the reset session's own SB (bin
``reset_x_same`` of ``cg_abort``), at one of its three resets, 6,000, 8,500
and 11,000 cycles after the first source read of a job of 8 SBs.


5.3 Interpolator unit test with coverage
----------------------------------------

The interpolator's unit testbench used to stop in the coverage build with a
missing response in the last cycles of its drain. The cause was in the
testbench. Its drain set both lanes idle at the same falling edge at which
the last loop had driven a request, so that request never reached a rising
edge, but it stayed in the expected queue. The test failed whenever the
random stream issued a request in that last cycle. The same seed gives a
different random stream with and without coverage, so with seed 1 only the
coverage build failed, and the build without coverage failed in the same
way with seeds 2 and 3. The drain now waits one clock before it sets the
lanes idle. The test passes with seeds 1 to 4 without coverage and with
seed 1 with coverage. Because the streams differ, ``make test`` (coverage
on) and the mutant runs (``COVERAGE=0``) do not apply the same stimulus to
a unit.

5.4 Cases for named holes
-------------------------

Five short cases were added for holes of section 5.2 and for the fault
rules of sections 7.5 and 9.2. Each is one of the short cases of
``make test`` and takes under half a minute of wall time when it passes. The bins below were read from the data file of each
case alone, before these cases joined the figures of section 5.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Case
     - Stimulus
     - Bins hit that section 5.2 lists as holes
   * - ``abort_own_sb_in_interp``
     - A session that searches alone is aborted 6,000, 8,500 and 11,000
       cycles after the first source read of each of three jobs of 8 SBs
     - ``cg_abort`` ABORT × busy with the aborted session (3 of 3 aborts),
       ``cg_quantum`` quantum ended by an abort (2)
   * - ``kill_behind_other_session``
     - One session is aborted and reset at its first window fill and
       faulted four times while another session's jobs of 8 SBs run. A
       fifth session is aborted and reset while four others hold the four
       window partitions. A session is reset with its job admitted and
       the engine idle.
     - ``cg_abort`` ABORT, session reset and fault × busy with another
       session (one each, the fault in 1 of 4 tries), session reset × idle
       (2), ``cg_quantum`` quantum ended by an abort (1) and by a session
       reset (1)
   * - ``candidate_ties_vy``
     - Flat planes, and planes that repeat every 8 rows and move by 3
       columns, searched with a cost table of one value and with a rising
       one
     - ``cg_tie`` candidates decided by vy (6), and every new tie bin
       except a fractional tie decided by vy
   * - ``fault_after_resume``
     - Killed job k's read faults held by the memory and returned with
       job k + 1's first failing read after RESUME (section 9.2, R11)
     - Not run on the coverage build. The case failed on the design before
       the AXI port dropped the faults of killed jobs.
   * - ``write_fault_after_resume``
     - Killed job k's record write response, SLVERR, held by the memory and
       returned with job k + 1's first source read after RESUME, failing
       and healthy
     - Not run on the coverage build

The early ends of ``cg_quantum`` with no SB accepted stayed open after these
cases, until ``open_quantum_kill`` (section 5.6) hit them. With the
fifth session waiting for a window partition, and in an earlier try with
quanta of one SB whose source rows the memory held, the abort and the reset
met no open quantum. Why the source unit took every SB of those quanta at
once was not examined, because the bodies of the units are not read for
the plan. ``cg_tie``'s own computation,
then by the quadrant rule, equalled the record in memory for every SB it
computed in the three runs on the coverage build (1, 32 and 12 SBs).

Seven more short cases were added for the holes that section 5.2 listed
before them. They are short cases of ``make test`` as well, and every one
passed on the coverage build. Run two at a time on the shared 8-core
machine (load average about 23), they took 178 s of wall time together, or
73 s of simulator CPU time, which adds about a minute and a half to ``make
test`` with ``TEST_JOBS=2``. The bins below were read from the data file
of each case alone.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Case
     - Stimulus
     - Bins hit that section 5.2 listed as holes
   * - ``every_session_and_mode``
     - Every session rung once as VoD and once as live. Sessions 0 to 15
       search one SB as VoD in the 16 modes of FAMILY, BD10 and
       QUARTER_STOP, and the other 48 jobs write back the averaged plane of
       a 16×16 frame.
     - ``cg_job`` sessions 10 to 31, every session × class pair, the 16
       modes, ``cg_irq`` sessions 10 to 31
   * - ``bilinear_fraction_phases``
     - Three bilinear jobs of 2 SBs whose source is the reference predicted
       at (19, 13), (−4, 19) and (13, −12) in eighth pel
     - ``cg_entry`` bilinear phases 3 and 4 in x, 3 and 5 in y
   * - ``stride_rules``
     - Three 10-bit descriptors 128 samples wide whose source, reference or
       averaged stride is a multiple of 32 below the row (224, 224 and 32
       bytes), each followed by RESUME
     - ``cg_rule`` the three stride rules
   * - ``read_write_responses``
     - EXOKAY for every OKAY response. In eight sessions DECERR on a
       descriptor, a source row, the first beat of every reference row and
       of every averaged reference row, an averaged row and every beat of a
       record, and SLVERR on the first beat of every reference row and of
       every averaged reference row. A ninth session runs two clean jobs.
     - ``cg_read`` DECERR and EXOKAY, each × every client, SLVERR × window
       and coarse, ``cg_write`` DECERR, DECERR × both clients
   * - ``commands_every_state``
     - Each command, CMD of 0 and CMD with two or three bits set, each
       after a read of STATE, in IDLE, in RUNNING (ENABLE at 0 holds the
       grants), in HALTED (after an ABORT and after a bad descriptor) and in
       RESETTING (the memory holds the source read for 30,000 cycles).
       RW-idle writes in RUNNING and RESETTING, a read of an empty session
       offset and writes of unmapped addresses.
     - Every bin of ``cg_command``, ``cg_apb`` RW-idle write refused, session
       read refused, unmapped write refused
   * - ``late_faults``
     - SLVERR on the source row of SB 7 of a job of 8 SBs. SLVERR on the
       completion write of a job of 1 SB, held by the memory for 30,000
       cycles while the next job, of 8 SBs, writes records.
     - ``cg_completion`` READ_ERROR and FLUSHED with records
   * - ``live_full_grant_wide_rows``
     - A live session with DEPTH 8 and a full cap bucket runs a 10-bit job
       of 8 SBs in one row of 512 samples. A VoD session runs 10-bit and
       8-bit frames 64 samples wide whose reference rows and averaged rows
       lie back to back in memory.
     - ``cg_grant`` live with a token × 8 SBs. No read burst of 16 beats
       (section 4.2).

The record in ``read_write_responses`` takes DECERR on every beat because
the model check reads a record as a whole. A record that is partly written
after an error, which section 5.5 of ``interface.rst`` allows, would fail
its range check on the entries left unwritten.

5.5 Held responses
------------------

The AXI memory model can hold the responses of chosen addresses. A hold names
an address range, or one window of a session as the case script set it, and
whether it holds read data, write responses or both. A transaction is caught
when its address is accepted and its first address lies in the range. Its
response becomes due after the given number of cycles or, with 0 cycles, 1 to 8
cycles after the script releases the hold, and then leaves under the usual
random backpressure. Data and response code are those the
transaction would have had unheld, so an injected SLVERR comes back at the
release. Up to eight holds can be armed at once, and a release disarms its hold.

A held response cannot stall a case silently. A wait for a hold to catch its
transactions fails at its time-out, the cycle watchdog prints every hold with
what it still holds before it stops the run, and a run whose script ends while
a hold still holds a transaction fails. The following table gives the script
commands.

.. list-table::
   :header-rows: 1
   :widths: 14 34 52

   * - Command
     - Fields
     - Effect
   * - ``hold``
     - Hold, kind, first and last address, cycles
     - Arms the hold for the range. Kind 1 holds read data, 2 write
       responses and 3 both.
   * - ``holdwin``
     - Hold, kind, session, window, cycles
     - The same for the range of one window of a session
   * - ``release``
     - Hold
     - Returns what the hold holds and disarms it
   * - ``holdwait``
     - Hold, count, time-out
     - Waits until the hold has caught the count, and fails after the
       time-out
   * - ``held``
     - Hold, count
     - Fails unless the hold still holds at least the count

The older ``holdr`` command, which returns held reads together with a trigger
read, is kept for the cases of section 5.4.

The top-level simulator binds a probe to the grant, quantum end and token ports
of the descriptor engine (``dv/tb/tb_mme_quantum_probe.sv``), in every build.
The ``waitopen`` command waits until a quantum of a session has been open for a
given number of cycles with none of its SBs handed on, and fails at its
time-out. ``emptyend`` prints how many SBs the session's last quantum reported
as accepted and, when its second field is 1, fails unless that was none.
``+quantum_trace`` prints every grant, SB token and quantum end.

5.6 Late faults and open quanta
-------------------------------

Four short cases use the holds. The late-fault cases follow section 9.2 and
R9 and R11 of section 10.1, with the expected completions from the model's
``SessionKills``, which applies faults, aborts and resumes in order and leaves
a fault of a killed job without effect. A fault of a job that was not killed
flushes every later admitted job, also one that an earlier fault, an invalid
descriptor or an ABORT had given its own code, and a completion write fault
keeps the code of its own job. The open-quantum cases reach a granted
quantum before its first SB is taken, which the cases of section 5.4 did not.
The following table gives the cases.

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - Case
     - Stimulus
     - Checks
   * - ``late_fault_killed_job``
     - Jobs k to k + 3 are killed by SLVERR on job k's first source row
       while job k + 2's first source row, also SLVERR, is held. After RESUME
       job k + 4 runs and job k + 5 takes a read fault. Job k + 2's read is
       then released before its completion is issued.
     - Every completion and record against the model, job k + 4 exact,
       HALTED with READ_ERROR, and a further job after RESUME
   * - ``late_fault_two_resumes``
     - Jobs k to k + 2 killed in the same way. Job k + 3 faults after the
       first RESUME. After the second, job k + 4 runs and job k + 5 faults,
       and only then is job k + 2's read released.
     - Job k + 4 exact, every other completion against the model, IDLE after
       a third RESUME
   * - ``open_quantum_kill``
     - A session searching alone has every read of its frame window held,
       so a quantum of its 8-SB job stays open with no SB taken. It is
       aborted, reset and faulted (SLVERR on the held first source row) in
       three rounds. Five sessions then run a job each at once, with the
       killed session's completion write held 300 cycles and a neighbour's
       reads 500 cycles.
     - Completion codes, no completion after RESET, RESETTING while the
       held reads are outstanding, HEAD and CPL_COUNT 0 after it, the window
       reached (``waitopen``), the quantum ended with no SB (``emptyend``
       strict), and every record of the five jobs exact, which needs the
       partition and the source slots back
   * - ``open_quantum_kill_busy``
     - The three rounds of ``open_quantum_kill``, each with another
       session's job of 3 SBs ahead of the held one and the kill given while
       its second SB is in fractional search
     - The same, with the other session's records exact and the quantum end
       only printed

In ``open_quantum_kill_busy`` the ABORT, the RESET and the fault each met the
interpolator busy with the other session (``cg_abort`` bins
``aborted_x_other``, ``reset_x_other`` and ``fault_x_other``). A case that
stops on ``$fatal`` leaves no data file, so a failing case adds no bins.

5.7 Kill state and flush order
------------------------------

The rules of section 9.2 of ``interface.rst`` on faults of killed jobs, and
the flush order of section 9.1, are checked in the descriptor engine and the
AXI port on their own, as the following table shows.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Check
     - What it covers
   * - ``make test-desc``, late faults
     - Session 7 runs four jobs, the third takes a read fault while the last
       two wait for their completions, and after RESUME two more jobs run and
       the last of them faults. A read fault of the first killed job and a
       record write fault of the second arrive before RESUME, after it, after
       the new jobs are issued, after the later kill, and after every
       completion. None of them makes a kill, and the new jobs keep their own
       outcome. A completion write fault of a killed job halts the session
       and flushes the job after it.
   * - ``make test-desc``, session reset
     - The same faults during RESETTING, after it, and beside the first job
       after it change nothing.
   * - ``make test-desc``, flush order
     - Four sessions with two aborted jobs each, none issued. No session
       sends its second job-end before each other waiting session has sent
       one.
   * - ``make test-desc``, quantum end at a kill
     - A session's first SB waits at the engine's output while the pipeline
       takes no token, and ABORT ends the quantum with 0 SBs within 10
       cycles, before the killed SB leaves.
   * - ``make test-desc``, ABORT beside a fault
     - Session 15 takes an ABORT and a fault together (rule R8). A fault of
       the ABORT's first job, given in the same cycle or one cycle ahead from
       the fault register, and also when the oldest job's completion is
       issued in the ABORT's cycle, halts the session with its own code, its
       job takes the code and the later ones FLUSHED. A fault of a later job
       leaves the ABORT first. A completion write fault, or a record write
       fault that reaches the engine after its job's completion, of a job
       older than the ABORT's first job goes first and flushes the rest. A
       fault one cycle after the ABORT finds its job aborted, a RESUME beside
       a fault of a killed job takes effect, and a RESET beside a fault of
       the same job wins. Each case checks the kill broadcast, that there is
       no second one, ERROR and the completion codes.
   * - ``make test-desc``, late completion fault
     - Session 16 runs one job at a time, and the port's pending report is
       raised for the last job as its completion is counted. STATE stays
       RUNNING with CPL_COUNT at HEAD until a completion write fault is
       taken, from the port or for one cycle from the fault register beside
       a command of another session, and then reads HALTED with WRITE_ERROR
       or WINDOW_FAULT. A pending read fault of the completed job only
       delays IDLE.
   * - ``make test-desc``, faults out of job order
     - Session 17 takes a record write fault of job 1 and then a read fault
       of job 0 with both jobs in their slots, a completion write fault of
       job 3 after a record write fault of job 4 with the job-ends in
       flight, and a read fault of job 6 after job 7's invalid descriptor
       halted it. The later job completes FLUSHED each time, and ERROR keeps
       the first code.
   * - ``make test-desc``, ABORT waiting for the port
     - Session 18 takes an ABORT while the port reports a fault of the
       session. The ABORT waits: a fault of its first job or a completion
       write fault of the job before goes first, a fault of a later job is
       dropped and the ABORT's kill follows within three cycles, a RESUME
       behind the waiting ABORT takes effect after the oldest job's fault,
       and a RESET ends the wait.
   * - ``make test-desc``, RESUME beside a fault
     - Session 19 is halted by a fault of its second job while the first,
       admitted before the halt, is not killed. A write fault of the first
       job two cycles before the RESUME, in its cycle, from the fault
       register or held at the port goes first (rule R18): the first job
       takes WRITE_ERROR, the halting job FLUSHED, ERROR stays READ_ERROR and
       the RESUME then makes the session RUNNING. A fault one cycle after
       the RESUME halts it again with WRITE_ERROR. An ABORT behind a waiting
       RESUME halts the session with ABORTED after it, and an ABORT of the
       HALTED session neither waits nor drops the fault.
   * - ``make test-desc``, descriptor fetch at a halt
     - Sessions 20 to 22 each have job k admitted and the fetch of k + 1 in
       flight with its last beat held. The beat is released from five cycles
       before to three cycles after the cycle in which the engine takes a
       read fault of job k from its register (session 20, also with k + 1
       invalid), a completion write fault of job k straight from the port
       (session 21), or an ABORT that waits for a fault at the port (session
       22, offset from the ABORT's cycle in the command register). The fetch
       is admitted exactly when its admission, two cycles after the last
       beat, comes before that cycle. Then HEAD counts it, the kill covers
       it, its slot is killed and it completes FLUSHED. Otherwise HEAD does
       not count it, its slot keeps its bit, no completion is written for
       it, and RESUME fetches it once more from HEAD, after which it
       completes OK or halts the session with BAD_DESCRIPTOR. One more round
       writes RESUME before the discarded fetch's last beat arrives. Session
       23 holds an invalid descriptor's job-end at the engine's output for
       0 to 40 cycles, and no fetch starts before RESUME.
   * - ``make test-desc``, jobs before a fetch fault
     - Session 24 admits a job of ten SBs, and the fetch of the next
       descriptor takes SLVERR while the job has no SB granted or while the
       first SB of a granted quantum waits at the output. The session halts
       with READ_ERROR and HEAD stays, the quantum open at the halt issues
       every SB it was granted, and the job is granted to its last SB while
       the session is HALTED and completes OK. Then CPL_COUNT equals HEAD
       and nothing has been fetched. The rounds end with nothing given,
       RESUME, an ABORT that is ignored, a window fault of the job, which
       takes its code while ERROR stays READ_ERROR, and RESET.
   * - ``make test-desc``, DOORBELL at the end of a reset
     - Session 26 is reset with reads outstanding, and DOORBELL = 1 is
       written in every cycle from their end under the registers' ring
       check and clear. Writes are refused while STATE reads RESETTING,
       which includes the cycle of the reset-done pulse, and the first one
       accepted finds HEAD and CPL_COUNT at 0, lands and fetches slot 0.
       ``a_reset_end_pulse`` and ``a_reset_end_state`` check at every reset
       that STATE reads RESETTING in the pulse cycle and IDLE with HEAD 0
       after it.
   * - ``make test-desc``, TAIL moved back
     - Session 27 holds the last beat of a fetch and writes DOORBELL = HEAD
       with its ApbEval from four cycles before to one cycle after the
       admission cycle, on the register file's DOORBELL outputs. The fetch
       is discarded exactly when ApbEval is no later than the admission
       cycle, with HEAD not counting it, no fault taken, also when its read
       fails, and the descriptor fetched and admitted once when rung again.
       A later write is refused by the ring check and the fetch is admitted.
   * - ``make test-regs``, DOORBELL in flight
     - Every DOORBELL write with full strobes shows on the outputs to the
       descriptor engine for exactly its ApbSelect and ApbEval cycles, TAIL
       changes only at the edge after them, to the value shown, and a write
       with partial strobes or a read shows nothing.
   * - ``make test-result``, killed job-end beside a late fault
     - A job-end that carries WRITE_ERROR or ABORTED waits while a fault of
       its session is pending at the port or in the engine's register, and
       takes FLUSHED from the completion fault's kill. A FLUSHED job-end does
       not wait.
   * - ``make test-desc``, assertions
     - ``a_killed_fault_no_kill`` checks in every cycle that a read or
       record write fault of a job that a kill has covered, until its
       sequence number is admitted again, makes no kill, except in the
       cycle in which a waiting ABORT takes effect with it.
       ``a_flush_wait`` checks the 33-cycle flush bound of section 9.1 of
       ``interface.rst`` while the token stream is ready, and
       ``a_flush_round_robin``, ``a_flush_service`` and ``a_flush_no_grant``
       check the lemmas of ``formal-desc-flush`` at 32 sessions.
       ``a_head_running`` checks that HEAD moves only while STATE reads
       RUNNING before and after, apart from the end of a session reset,
       ``a_no_fetch_past_invalid`` that no fetch is requested while the
       session's last admitted descriptor is invalid, and the read responder
       that every descriptor read is at the ring slot of HEAD.
   * - ``make test-axi_port``, fault order
     - Faults of killed jobs, read faults of completed jobs, a kill of a
       held fault and a completion issued while a record write fault is
       held. A live job's fault always reaches the output, a write fault is
       marked as a completion fault exactly when it belongs to the last
       completion, and the pending slot of a session is held only while a
       fault of it was raised.
   * - ``make formal-desc-order``, fetch past TAIL
     - By k-induction at depth 4, with four sessions and TAIL and the
       DOORBELL outputs of the register file free in every cycle: a fetch
       that has seen, from its start, TAIL of its session at its index or a
       DOORBELL write of its session with that value on those outputs is
       neither admitted nor faulted. The check follows the fetch with its
       own session and index registers. ``formal-desc-cover`` reaches the
       admission cycle of such a fetch.
   * - ``make formal-desc-killed``
     - The property of ``a_killed_fault_no_kill`` by k-induction at depth 4,
       with four sessions and the watched job and session free. A kill in
       the cycle after such a fault is allowed only when a waiting ABORT
       takes effect with the fault, and it must then have the code
       ABORTED.
   * - ``make formal-desc-flush``
     - With the token stream ready and four sessions, by k-induction at
       depth 4: no grant is taken while a flush waits, a waiting flush sees
       at most three flushes of other sessions picked before its own, and a
       flush leaves the issue stage within four cycles of its pick. The
       33-cycle bound is summed from these and the quantum bound by hand. A
       direct proof of the cycle bound by k-induction at depth 8 did not
       close (induction failed) and is not part of ``make formal``.

The model check of a top-level case follows sections 5.5, 6.10, 7.4 and 9.4
of the interface specification for the records of a job that does not
complete with OK. The testbench writes the address of every write beat that
took an error response into ``write_errors.txt`` beside ``actual.hex``. The
case generator writes into ``slots.txt`` the completion slot of every job,
the windows of every session, and every job put in the ring before a RESET
command of its session, which that reset may kill.

A record may have taken a WRITE_ERROR when it holds a beat that took an error
response. It may have taken a WINDOW_FAULT when no single write window of its
session holds it whole, because the firewall refuses a burst that spans two
windows and the split of a record into bursts is free. Such a record is
exempt from the check when its job's completion, read from the memory after
the run, carries any code other than OK and the record is one of the RECORDS
started. The job's own code can differ from that of the record's write,
because a fault of a killed job changes nothing. A job that a session reset
may have killed, and whose slot holds no completion of its own, gets the same
exemption for any of its records. A record of such a job that lacks some of
its beats is printed as partly written and not checked, because a session
reset completes only the bursts already issued.
Each exempt record is printed with what the memory holds in its place.
Every other record below RECORDS must be present with all 24 beats and pass
the range and SAD checks, and no record at or above RECORDS may be written or
hold a beat that took an error response. Together with the testbench's
compare of every expected beat, exact or untouched, a started record
therefore equals the model's record bit for bit. A job whose slot holds no
completion of its own for another reason (the completion write failed, a
later job reused the slot, or the job was never admitted) gets no exemption,
and each of its written records must be whole and pass the checks. For every
job that completes with a code other than OK, and every job without a
completion whose records are in the memory image, the check prints one
``FAULTED`` line with the records read, checked whole, untouched, exempt and
partly written.

No top-level case places a record across two write windows. The guard area
at the end of every window would then lie under the record, and the
testbench flags every beat in a guard area. The model self-test (``make
test-model``) checks that exemption, and ``write_fault`` checks the one for a
job killed by a session reset.

The memory image after a run holds only the beats that ``expect.hex`` lists,
so a record that the case does not expect reads as zero and is skipped. When
such a record lies below RECORDS, the check prints it as unseen.

The records of a faulted job are expected in one of three ways. A record
that must have been started, because a later record of the job was started,
is compared exactly. A record holding a beat that took an error response is
listed with no byte compared, because section 5.5 of the interface
specification lets it be missing or partly written, and the record check
then prints it as exempt. Any other record is compared where it was written
and may be left untouched, and the record check ties what was written to
RECORDS. The completion's RECORDS field itself is left free wherever it
depends on timing. The following table gives the faulted jobs whose records
the top-level cases expect.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Records of the faulted jobs
   * - ``write_fault_mid_record``
     - Job 1 of each session. Records before the failed one (SB 1 in
       session 0, SB 2 in session 1) exact, the failed record masked, the
       later ones exact where written.
   * - ``write_fault_after_resume``
     - Job k, ABORTED, in both rounds. Its first record, whose write took
       the held SLVERR, masked, and its second exact where written. Job
       k + 1 of the failing round exact where written.
   * - ``fault_after_resume``
     - Job k, which has no SEARCH_EN, with RECORDS 0 and its record area
       untouched. Its averaged rows are not expected, because the
       specification sets no content for the averaged plane of a faulted
       job. Job k + 1 of the three failing rounds exact where written.
   * - ``abort_fault_same_job``
     - Job k exact where written. Its record in the write sweep, whose
       burst took SLVERR, is expected the same way and not masked, which
       holds because the memory drops every beat of a burst that takes an
       error response. The record check exempts it.
   * - ``completion_write_fault_race``
     - Job k's record exact in every round, because every record of a job
       has its write response before the job's completion is issued. In the
       read error rounds, the other session's faulted job and the job after
       it exact where written. The other session's single job of the write
       error rounds exact.
   * - ``write_fault``
     - Job 1 of sessions 0 to 2 and the FLUSHED job 2 after it, with
       RECORDS left free. Session 0's SB 0 exact, its failed SB 1 masked and
       the later records exact where written. Session 1's record area lies
       in a read-only window and is poisoned, so every started record is
       exempt and the others must stay untouched. Session 2's records exact
       where written, its averaged rows not expected. Session 3's single
       job takes SLVERR on its first record burst, whose response is held
       until a session reset has killed the job. Its completion slot must
       stay untouched and its record is exempt.
   * - ``fault``
     - The ABORTED job of session 2, the READ_ERROR job of session 0 and
       its FLUSHED follower (RECORDS free, completion untouched if never
       admitted or killed by the session reset that follows), each exact
       where written. The record area of session 1's invalid descriptor
       untouched.
   * - ``irq_sessions``
     - The READ_ERROR job of session 2 exact where written. The record areas
       of the invalid descriptors of sessions 1 and 3 untouched.
   * - Other cases that expect a job through ``expect_killed``
     - That job exact where written.

Jobs expected through the model's ``run_session`` with a forced or window
fault code (``isolation``) are checked by their codes only, and the record
check sees none of their records.

Every job of a case carries its own TAG. The generator numbers the tags of a
session in the order in which the case makes its jobs, so jobs made before
any of them is put in the ring, and the jobs of a new ring after a session
reset, differ as well. The testbench compares the TAG of every expected
completion and record beat, so a completion or record that carries another
job's tag is a mismatch.

The case ``write_fault_mid_record`` injects SLVERR on beat 12 of one record
and DECERR on beat 20 of another, each in its own session, so the faulted
record is partly written. The record in ``read_write_responses`` still takes
DECERR on every beat.

5.8 Kills around the region copy
--------------------------------

Integer refinement copies the regions of its SB from the window partition in
two phases, regions A and B0 to B3 and then the block regions, and the
partition is released when the copy ends (``architecture.rst`` section
11.5.2). Five short cases kill an SB in each phase and before its copy
request, and refill a partition freed by kills. The copy rules that they
check are those of that section, because the copy is not seen at the ports
of the block.

The copy probe (``dv/tb/tb_mme_copy_probe.sv``) is instantiated in
``tb_mme_top`` and watches nets of ``mme_top`` through the hierarchy: the copy
request and its pulses, ``copy_abort``, ``part_done``, the kill pulses of the
descriptor engine, the window check of integer refinement, ``resident`` and
the SB tokens that leave the reference cache and integer refinement, and it
takes the AR handshake from the AXI ports of ``mme_top``. It reads no signal
inside a unit. The token whose window check passed last is
taken as the token in integer refinement until it is handed on, and a copy
request is matched to it by partition and SB. The probe checks the rules
below in every case. Each finding is printed, and it fails the run only in a
case that arms the probe with ``copycheck``, which the five cases do.

* A request is accepted only when no copy runs, and every accepted request
  gets exactly one ``copy_ab_done`` and then one ``copy_block_done``, both
  possibly in one cycle.
* ``copy_block_done`` comes at most 8 cycles after a kill pulse that covers
  the token of a running copy. A token killed before its copy request gets no
  request afterwards, and a ``part_done`` naming its partition comes before
  the next window check.
* ``copy_abort`` is high only from the cycle after an acceptance to the cycle
  before ``copy_block_done``, and only for a killed token.
* A copied token is not handed on before its ``copy_block_done``.
* At ``copyend`` no copy runs, the request and ``copy_abort`` are low, and
  every partition has had one ``part_done`` for each SB token that left the
  reference cache carrying it, so no partition is in use. A token already
  killed when it leaves the cache may carry no partition, so its
  ``part_done`` is allowed and not required, and a strip pinned by such a
  token is not seen by this count. In the two cases whose sessions 3 to 5
  take a partition each after the kill, a partition left in use would also
  stop one of them.

The probe also prints every window wait of the first SB after a partition
assignment, seen as the session's ``resident`` bit rising, with the terms of
the bound below. The following table gives the script commands that read
the probe.

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Command
     - Fields
     - Effect
   * - ``copycheck``
     - On
     - Arms the probe, so that its findings fail the run
   * - ``copywait``
     - Session, count, time-out
     - Waits until the session's copies have given the count of
       ``copy_ab_done``, and fails after the time-out
   * - ``copyreqwait``
     - Session, count, time-out
     - The same for accepted copy requests
   * - ``winwait``
     - Session, count, time-out
     - The same for passed window checks
   * - ``killarm``
     - Session
     - Records the next kill pulse of the session. The first one after reset
       is recorded without it.
   * - ``killphase``
     - Session, phase, own
     - Fails unless the recorded kill met the copy engine in the phase (0 no
       copy, 1 A and B0 to B3, 2 block regions) and covered the token in
       integer refinement exactly when own is 1. A covered token must have
       been released, within 8 cycles when its copy ran.
   * - ``moved``
     - Session
     - Fails unless an SB token of another session has carried, after the
       recorded kill, the partition of the session's last SB token before it
   * - ``partkeep``
     - Session
     - Fails if the SB tokens of the session not killed at the reference
       cache have carried more than one partition since reset
   * - ``order``
     - Count, up to five sessions
     - Fails unless the first SB tokens after reset left the reference cache
       for these sessions in this order
   * - ``refill``
     - Session
     - Fails unless the session's first window check after its last
       partition assignment came after kills and ended within the bound
       below
   * - ``refillwait``
     - Session
     - As ``refill``, and fails also when that check found the window
       filled, so that a case without a window wait cannot pass
   * - ``copyend``
     - None
     - The end checks above

The refill bound is taken from the beat counts of ``architecture.rst``
section 11.5.2. A window wait after kills fails the run when the window check
ends more than L + 2,016 + B + S + A + 16 cycles after the session's ``resident``
bit rises. A check that passes within 3 cycles of its request, the cycles of
the window check itself, found the window filled and is not a wait, whenever
the SB arrived. ``refill`` passes such a check, and ``refillwait`` fails
it. The terms are given below.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Term
     - Meaning
   * - L
     - The largest read latency of the memory model at the check
   * - 2,016
     - The beats of a full 10-bit refill, 14 strips of one beat on 144 rows
   * - B
     - Read beats that the R channel carried in between, less the first
       2,016 beats of window fills in the session's own windows
   * - S
     - Cycles in between in which the memory model held back a read beat
       that was due, by its random stall
   * - A
     - Cycles from the assignment to the acceptance of the first fill read
       in the session's windows in which ARVALID was high and the memory
       model held ARREADY low, whatever the read
   * - 16
     - The issue of the first fill read and the window check

The R channel carries at most one beat a cycle. Once the partition is
assigned, the first fill read is presented within a few cycles. The memory
model draws ARREADY at random in every cycle, and the AR channel holds one
address at a time, so every cycle in which an address waits for ARREADY
before the first fill read is accepted (A) delays that acceptance by one
cycle, whether the waiting address is the fill read or a read ahead of it.
The model makes the data of an accepted read due at most L cycles after
the acceptance. From then on every cycle carries a fill beat of the refill,
another beat (B) or a held beat (S), as long as the fill keeps enough reads
outstanding to cover the latency. The reset value of OUT_MIN allows this,
because 32 bursts of one 14-beat fill row return 448 beats in 400 cycles.
The last fill beat therefore lands by the bound, and the window check passes
then.

Address waits after the first fill read is accepted are not counted. Such a
wait delays the data of a later fill read, but every accepted fill row
makes up to 14 beats due at once, and the model holds ARREADY low with the
same chance as a due beat, so the beats already due are expected to cover
the wait. The probe does not check this, and a run in which the due beats
ran out during the refill would fail the bound through the testbench. The
memory model holds back a due beat and ARREADY in about one cycle in five,
and S and A add those cycles back, so the case keeps its random
backpressure. ``architecture.rst`` section 11.5.7 gives the same bound. A
fill that reads fewer than 2,016 beats, at a frame edge or at 8 bits, only
makes the bound looser, and so does a wait counted in A before the fill read was presented.
When the R channel is busy with due beats throughout, the bound exceeds the
elapsed cycles only by the part of the 16 cycles that the issue and the
check did not use, so a wait that meets it does so by a few cycles.

The cases are given in the following table. Besides the checks in the
table, the completions and records of every job are compared with the model,
as in every case.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Case
     - Stimulus
     - Checks
   * - ``abort_during_block_copy``
     - Session 2 runs a full-range job of 3 SBs alone, and after a global
       reset again beside session 1's full-range job of 3 SBs and a second
       job. ABORT of session 1 is written 300 cycles after
       ``copy_ab_done`` of its first SB, in its block copy of about 835
       cycles. Sessions 3, 4 and 5 then run a full-range job of one SB
       each.
     - ABORTED and FLUSHED (``killphase 1 2 1``, release within 8 cycles),
       session 2's records and completion byte-identical to its run alone
       (``snap`` and ``same``), session 1's partition taken by another
       session (``moved``) whose records equal the model, ``copyend``
   * - ``reset_during_ab_copy``
     - As above, with RESET of session 1 written 100 cycles after its first
       copy request is accepted, in the copy of A and B0 to B3 of about 275
       cycles
     - IDLE with HEAD and CPL_COUNT at 0 and no completion in either slot
       (fenced), ``killphase 1 1 1``, and the same release, isolation and
       end checks
   * - ``fault_before_copy_request``
     - Session 1 runs a full-range job of 4 SBs and a second job. The first
       source row of SB 1 takes SLVERR, held by the memory until SB 0 has
       passed its window check and released 100 cycles later, in the 448
       cycles of its candidate checks. After RESUME a full-range job of 4
       SBs runs.
     - READ_ERROR and FLUSHED, ``killphase 1 0 1`` (no copy request and a
       ``part_done`` of the killed SB's partition), the resumed job equal to
       the model, the session on one partition throughout (``partkeep``),
       ``copyend``
   * - ``aborts_before_refill``
     - Sessions 1 to 5 are rung with ENABLE at 0 and granted in session
       order once every job is admitted, at a fixed read latency of 400
       cycles. Sessions 1 and 5 run 10-bit full-range jobs of 2 SBs, and
       sessions 2, 3 and 4 one SB each. Sessions 2 to 4 are aborted 600
       cycles after ``copy_ab_done`` of session 1's first SB, late in its
       block copy, while session 5's first SB waits for a partition.
     - ABORTED for sessions 2 to 4 (``killphase`` with phase 2 and own 0),
       the grant order (``order 5 1 2 3 4 5``), session 5's window wait
       printed and within the refill bound (``refill 5``), the records of
       sessions 1 and 5 equal to the model, ``copyend``
   * - ``refill_wait_behind_aborts``
     - Sessions 0 to 4 are rung with ENABLE at 0 at a fixed read latency of
       400 cycles. Session 0 runs a 10-bit full-range job of 5 × 3 SBs on a
       320 × 192 frame with WEIGHT 7, so that its first visit ends after
       SB 6. Sessions 1 to 4 then get one SB each, session 1 at a range of
       ±16 × ±8, and session 4 takes session 0's partition. Sessions 2 to 4
       are aborted 600 cycles after ``copy_ab_done`` of session 1's SB. SB
       (2, 1) of session 0, whose window lies wholly inside the frame, then
       takes session 1's partition with a full refill. The memory holds back
       four due read beats in five from the aborts until that SB's window
       check.
     - ABORTED for sessions 2 to 4 (``killphase`` with phase 2 and own 0),
       a window wait of session 0 required and within the refill bound
       (``refillwait 0``), the records of sessions 0 and 1 equal to the
       model, ``copyend``

The four cases and ``smoke`` were run one at a time on the design that
joins the block rule of coarse search, the reference cache, integer
refinement and fractional search, on the coverage build with seed 1,
through ``make test-top-<case>``. Every one passed, and the four took 27,
27, 13 and 16 s of wall time, the build not included.
``refill_wait_behind_aborts`` was added later and was run in the same way
on the same design with ``aborts_before_refill``, ``smoke`` and ``fault``,
which passed again. It passed in 14 s of wall time on that design, and it
passes on the present one with the A term of the bound, as given below. The
following table gives what the probe recorded.

.. list-table::
   :header-rows: 1
   :widths: 28 36 20 16

   * - Case
     - Kill met
     - Partition released
     - Cycles
   * - ``abort_during_block_copy``
     - The block copy of session 1's SB
     - 3 cycles after the kill, taken by session 5
     - 54,408
   * - ``reset_during_ab_copy``
     - The copy of A and B0 to B3 of session 1's SB
     - 3 cycles after the kill, taken by session 5
     - 54,075
   * - ``fault_before_copy_request``
     - Session 1's SB before its copy request
     - By ``part_done`` 8 cycles after the kill
     - 23,275
   * - ``aborts_before_refill``
     - Session 1's block copy, for each of sessions 2 to 4
     - Not covered by the kills
     - 29,735
   * - ``refill_wait_behind_aborts``
     - Session 1's block copy, for each of sessions 2 to 4
     - Not covered by the kills
     - 84,778, and 84,885 on the present design

``aborts_before_refill`` does not reach a window wait on this design.
Session 5's first SB passed its window check in 2 cycles, 7,892 cycles after
its partition was assigned, so the bound was not applied. Its refill is 512
beats, because the first SB of a job lies at the frame corner and needs 104
rows of at most 9 strips, 936 beats at most at 10 bits. The architecture
estimates the wait at about 1,070 cycles for a refill of 2,016 beats, which
only an SB away from the top and left edges needs, so a case that waits must
refill an interior SB behind kills. Every window check of the other four
cases passed in 2 cycles. The probe prints every wait after an assignment
and marks the ones without a kill, but such a wait does not fail a run. The
first SB of a session that takes a partition on an idle engine always waits
for its fill, and the architecture gives no condition that tells that wait
from one behind searched SBs, which its rule means.

In ``refill_wait_behind_aborts`` SB (2, 1) of session 0 first waited 4,235
cycles for its window. The wait ended 17,679 cycles after the partition
assignment, within the bound of 17,685 cycles (L 400, 1,445 other beats and
13,808 held cycles), and the fill read 2,189 beats. The simulator was also run
by hand on the case generated with 60, 70, 75, 85 and 90% held beats in place
of 80%. At 60% there was no wait, and the others waited 327 to 13,117 cycles
and met the bound by 6 or 7 cycles. These runs were made on the RTL before the
coarse SAD rows were given registered inputs.

Before the A term was added the case failed on the present design, in the
coverage build and the plain build alike. SB (2, 1) waited 4,887 cycles, and
the wait ended 17,840 cycles after the assignment, 16 cycles past the bound
of 17,824 then (L 400, 1,475 other beats and 13,917 held cycles), with 2,211
fill beats. A trace of a copy of the testbench, not kept, found the cause in
the memory model and not in the design. The model applies its stall to
ARREADY as well as to the R channel. The first fill read was presented 11
cycles after the assignment and was accepted 23 cycles later, so its data was
due 434 cycles after the assignment, and no other read was due in between.
With A the case passes in the coverage build
(``make test-top-refill_wait_behind_aborts``). The wait and the elapsed
cycles are unchanged, A is 23 cycles, and the bound of 17,847 is met by 7
cycles. A copy of the probe with the 16 cycles cut to 8, not kept, fails the
case by one cycle. The plain build was not run with the A term.

At the memory model's usual backpressure of one held beat in five, the SB
behind the kills reaches integer refinement after even a full refill has
ended, so no wait arises. A copy of the case with that backpressure throughout
was run on the present design with a trace of the token handshakes, the
partition assignments and the slot releases, added for that run and not kept.
Session 0 was assigned its partition 1,633 cycles after ``copy_block_done`` of
session 1's SB, in the cycle after session 4's killed token left the reference
cache. SB (2, 1) of session 0 left the cache 3,628 cycles after the
assignment, and the killed tokens of sessions 2 to 4 left integer refinement
87 to 165 cycles after that, 3,288 to 3,366 cycles after session 1's SB had.
SB (2, 1) passed its window check 6,523 cycles after the assignment, with no
wait and 9,724 cycles after the window check of session 1's SB. The trace
first recorded here gave the same times within 17 cycles. ``architecture.rst``
section 11.5.2 gives the cause and the times of each step. The case therefore
holds back four due beats in five from the aborts until that window check.
This slows the refill about five times and the path of the SB through the
source unit and coarse search much less.

5.9 Gate-level simulation
-------------------------

``make gl`` runs two checks on the netlist that ``make synth UNIT=<unit>``
leaves for each unit. It fails when any unit has no netlist or when either
check of any unit fails. Neither check is part of ``make ci``.

``make gl-top`` builds the top-level testbench with one unit's netlist in
place of its RTL and runs the ``smoke`` case, once for each unit. The case
passes only when the records equal the reference model and every grant
agrees with the scheduling reference. ``dv/gl/gl_model.py`` writes the
netlist with every standard cell replaced by the function of its slow-corner
Liberty description over the nets on its pins, as one continuous assignment
per output and one always block per flop with its clear and preset. The RAM
macros take ``syn/fakeram_models.sv``. Verilator needed about 16 kB per cell
when it read the cells as module instances and about 7 kB in this form. For
``mme_interp`` the model also writes each unnamed net with one driver and one
reader into the reader's expression, which leaves 404,000 of its 722,000
nets. Verilator simulates two states, so this check covers the function of
the netlist and not its unknown values. The netlists of ``mme_sched`` and
``mme_axi_port`` sit behind the port adapters of ``dv/gl``, because synthesis
flattens their unpacked array ports into vectors. A netlist has no
parameters, and ``dv/gl/gl.vlt`` waives the interpolator latency that
``mme_top`` gives ``mme_frac``, which equals the default that the netlist was
synthesized with.

``make gl-reset`` runs ``dv/gl/tb_gl_reset.sv`` in Icarus on each unit's
netlist alone. Every register and the reset start unknown and every other
input is held at zero. The check fails when any valid, ready, done or
interrupt output or any AXI or APB handshake output is unknown in one of the
32 cycles after reset. The netlists take the platform's Verilog cell models,
except ``mme_interp``, which takes the function model of ``make gl-top``
because the platform's models need about 7 GB in Icarus. The function model
evaluates each cell as the sum of products of its Liberty function, so an
unknown input can leave an output unknown where the cell itself would not
(a multiplexer with an unknown select and equal data), and the check is the
stricter for it.

``make gl-top-interp_line`` and ``make gl-reset-interp_line`` check the
netlist of ``mme_interp_line`` alone, which ``make synth UNIT=interp
MODULE=interp_line`` writes. ``gl-top-interp_line`` builds the top-level
testbench with the RTL of every unit, ``mme_interp`` and its lanes included,
and with the function model of the line netlist in place of each of the 46
line instances, and runs the ``smoke`` case. The netlist keeps the module
name, port names and port widths of the RTL, so no adapter is needed. The
line's own assertions are lost with its RTL, while those of
``mme_interp_lane`` and ``mme_interp`` still run. Verilator writes the code
of a module that it does not inline once for each instance, so this build
still holds the cells of all 46 lines and saves the whole unit's synthesis
more than its memory. ``gl-reset-interp_line`` runs ``dv/gl/tb_gl_reset.sv``
on the line netlist with the platform's cell models. The line has no reset
and no control output, so the testbench loads zero into every stage while
reset is asserted and holds the loads low after it. The check fails when any
of the 80 sample output bits is unknown in one of the 32 cycles after reset,
which shows that the netlist keeps no state outside its loaded stages.
Neither target checks the lanes' control logic or the netlist of the whole
unit, so they do not replace ``gl-top-interp`` and ``gl-reset-interp``, and
``make gl`` does not run them.

``make gl`` was run as a whole on the netlists of the synthesis table of the
README, all made in one checkout from the RTL of commit ``4ade84f``, with
``JOBS=8``. It passed in 1 h 4 min, and its largest process took 5.61 GB.
The simulators of ``sched``, ``result``, ``desc`` and ``regs`` had been built
by a ``make gl-top JOBS=2`` run of the same netlists that was stopped after
those four units, and ``make gl`` reused them. Layouts ran beside its
``gl-top`` builds of the first four units, and the detailed route of one
layout beside its ``gl-reset`` runs. The following table gives each unit
with the first twelve hex digits of the MD5 sum of its netlist and the time
the netlist was written. The ``interp`` netlist is byte for byte that of
release 1.0.

.. list-table::
   :header-rows: 1
   :widths: 16 22 26 18 18

   * - Unit
     - Netlist MD5
     - Written (UTC)
     - ``gl-top``
     - ``gl-reset``
   * - ``axi_port``
     - ``f49a3c0de330``
     - 2026-12-23 16:41
     - pass
     - pass
   * - ``coarse``
     - ``063124fc5c78``
     - 2026-12-23 16:51
     - pass
     - pass
   * - ``desc``
     - ``688132bc6443``
     - 2026-12-23 17:35
     - pass
     - pass
   * - ``frac``
     - ``0ff93e373663``
     - 2026-12-23 17:03
     - pass
     - pass
   * - ``interp``
     - ``fdd4203a92e9``
     - 2026-12-23 18:12
     - pass
     - pass
   * - ``intref``
     - ``50a70ec676b8``
     - 2026-12-23 17:30
     - pass
     - pass
   * - ``refcache``
     - ``ec5f52ef0986``
     - 2026-12-23 17:18
     - pass
     - pass
   * - ``regs``
     - ``cd7b12379853``
     - 2026-12-23 16:34
     - pass
     - pass
   * - ``result``
     - ``f400f0cfcc2f``
     - 2026-12-23 17:50
     - pass
     - pass
   * - ``sched``
     - ``557c58009188``
     - 2026-12-23 17:47
     - pass
     - pass
   * - ``source``
     - ``c450e62e6335``
     - 2026-12-23 17:42
     - pass
     - pass

The ``gl-top`` build of ``mme_interp`` writes the function model of its
722,000 cells, and its ``gl-reset`` takes the same function model in
Icarus. In release 1.0 ``make gl-top-interp_line`` passed on the line
netlist in 11 min 7 s with a 6.29 GB peak of the sum of its processes, and
``make gl-reset-interp_line`` in 3 s. The netlists of the datapath units must
be made again with ``make synth UNIT=<unit>`` whenever their RTL changes, and
``make gl`` takes whatever netlist is on hand.

5.10 Races at exact cycles
--------------------------

Two cases place an error response and a racing event at chosen cycles
of each other. The memory model holds the response as in section 5.5, and the
``releaseat`` command hands it over in a given cycle, ahead of the random
stall and of every other due beat or response. The ``apbwat`` command starts
an APB write so that its access phase (``apb_penable_i`` high) falls in a
given cycle. Both count from an origin set by ``race``. In the cycle count of
the memory model, an offset of 0 puts the first access-phase edge of the
write on the same rising edge as the handshake of the first beat of the read
response, or of the write response. Where the two events take effect inside
the block is not seen at its ports, so each case sweeps the offset across the
latencies of the ports. ``racewait`` fails the run when a response left the
memory in another cycle than the one given. ``outcome`` reads the session's
ERROR and the code of one completion in memory and fails unless the pair is
one of the two given.

Both cases wait for HEAD to cover every job of a round before the race, so
they rely on the engine fetching ahead, which the specification allows but
does not require.

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - Case
     - Stimulus
     - Checks
   * - ``abort_fault_same_job``
     - Rounds of three jobs of one SB, all admitted. Job k's first source row
       (session 0) or first record burst (session 1) takes SLVERR, held by
       the memory. ABORT is written with its access phase 10 cycles before to
       10 cycles after the response, once for each offset, and also while the
       response is still held and after the session has halted. RESUME ends
       each round.
     - Rule R8 of ``interface.rst``: ERROR and job k's code are both ABORTED or
       both the fault's code at every offset, exactly ABORTED when the ABORT
       comes before the release, exactly the fault's code when it comes after
       the halt. Job k's record exact where it was written. Jobs k + 1 and
       k + 2 FLUSHED, HEAD and CPL_COUNT at k + 3, IRQ_PENDING.ERROR set.
   * - ``completion_write_fault_race``
     - Rounds of three jobs of one SB. Job k's completion write takes SLVERR,
       held by the memory until every record of job k + 1 has been written.
       The response then meets, in turn: nothing, another session's read
       error response at offsets −2 to 2, the completion write error
       response of another session's single job at −2, −1, 1 and 2, and
       ABORT, RESUME and RESET of the same session at −4 to 4 and ABORT and
       RESET of another session at −1 to 1.
     - Section 7.5, the Completion row, and R7, R8, R10, R12 and R16: CPL_COUNT
       and HEAD at k + 3, WRITE_ERROR, job k's record exact, job k + 1 FLUSHED
       with RECORDS 1 and its record exact, job k + 2 FLUSHED. With ABORT of
       the same session, job k + 1 FLUSHED and ERROR either ABORTED or
       WRITE_ERROR, because the completion fault re-codes an ABORTED job-end
       (section 9.2). With RESET of the same session, IDLE with HEAD,
       CPL_COUNT and ERROR at 0 and job k + 1 either FLUSHED or without a
       completion. The other session's own
       outcome in every round, with the records of its faulted job exact
       where written (section 5.7).

Both cases were first run through ``make test-top-<case> JOBS=2
COVERAGE=0``, with seed 1 and the scheduling reference on, on the design
before the descriptor engine ordered a command against a meeting fault and
before the result writer held a job-end for a pending fault of its session.
Both failed there. ``abort_fault_same_job`` gave, in the write sweep at
offset 1, ERROR ABORTED with job k WRITE_ERROR and job k + 1 ABORTED instead
of FLUSHED. ``completion_write_fault_race`` gave job k + 1 OK instead of
FLUSHED, while ERROR read WRITE_ERROR, with another session's read error 2
and 1 cycles before the completion write error, with RESUME of the same
session at 0, and with ABORT and with RESET of another session at 0. Both
passed on the design of that time, run the same way, and the following table
gives those runs. When the rule of section 9.2 changed so that a completion
fault re-codes an ABORTED job-end to FLUSHED, the case still allowed ABORTED
for job k + 1 in its rounds of ABORT of the same session, and it failed two
of them (offsets −4 and −3), where the design gave ERROR ABORTED and job
k + 1 FLUSHED as the rule requires. The allowed outcome now follows the
rule.

.. list-table::
   :header-rows: 1
   :widths: 24 12 14 50

   * - Case
     - Simulated time
     - Time
     - Result
   * - ``abort_fault_same_job``
     - 384 us
     - 67 s simulator wall, 48 s CPU
     - Passes. Read sweep: ABORTED with ABORTED while the response is held
       and at offsets −10 to 0, READ_ERROR with READ_ERROR at 1 to 10 and
       after the halt. Write sweep: ABORTED with ABORTED while held and at
       −10 to −1, WRITE_ERROR with WRITE_ERROR at 0 to 10 and after the halt.
   * - ``completion_write_fault_race``
     - 1 ms
     - 218 s simulator wall, 139 s CPU
     - Passes in every round.

With the record of job k and the records of the other session's faulted job
in the read error rounds expected (section 5.7), ``make
test-top-completion_write_fault_race JOBS=2`` passed again, with seed 1 and
coverage on, in 90 s of simulator wall time and 85 s of CPU time.

``abort_fault_same_job`` is one of the short cases.
``completion_write_fault_race`` takes more than a minute of simulation, so it
runs only through its own target and no aggregate target runs it.

Two responses on the B channel cannot share a cycle, so the nearest that
``completion_write_fault_race`` places two completion write errors of
different sessions is one cycle apart. A read and a write error response do
meet in one cycle at offset 0. The slot of job k itself is not checked,
because its content is undefined, but its record is.

The other session of the read and write error rounds is set up after the
first, because a held read of one session stopped the SBs of another session
behind it in the pipeline, and a job-end that waited for the held completion
response of its own session stopped the completions of another session. Each
stop lasted until the time-out of 262,144 cycles in an earlier form of the
case. A held response is outside the read latency of the memory model, so
neither stop breaks a bound of the specification.

The completion order monitor of the memory model accepts, after a session
reset, completions in the slots that follow the old ring position until the
first completion of the new ring. A completion issued before RESET is still
written (section 9.4), and the monitor used to fail it.

Seven more short cases check rules of fault order. They use the commands
above and two more. ``pollpath`` reads a register back to back until it shows its final
value and fails when an earlier read shows anything but the one value allowed
on the way. ``apbr2`` reads a register that may hold one of two values. Where
the specification orders two events only when they meet in one cycle, a round
one or two cycles off accepts either order, but the job codes are the same in
both. Each job of a round has its own TAG, which is compared in its
completion and in every record of it that the case expects. The following
table describes them.

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - Case
     - Stimulus
     - Checks
   * - ``late_completion_fault_idle``
     - Rounds of one job, the last of its session, whose completion write
       takes SLVERR. The memory holds the response 32 cycles (just past its
       longest write latency), 20,000 cycles, and in nine more rounds until
       a release at a fixed cycle, with another session's read error
       response at −2 to 1, its record write error response at −2, −1 and 1,
       or ABORT of another session at −2 to 1.
     - Sections 4.2 and 7.5: STATE reads RUNNING at every read from the
       hold until it reads HALTED, never IDLE. HEAD and CPL_COUNT at k + 1,
       ERROR WRITE_ERROR, IRQ_PENDING.ERROR set and ``irq_o`` high with
       IRQ_PENDING.DONE cleared. The other session halts with its own code.
   * - ``fault_order_two_jobs``
     - Rounds of three jobs of one SB. In session 0 job k's completion write
       and job k + 1's first record burst take SLVERR. Job k + 1's response
       is released first and the session halts, then job k's, and in two
       more rounds the two responses come in consecutive cycles in either
       order. In session 1 job k's first record burst and job k + 1's first
       source row take SLVERR, with job k + 1's fault taken first, both
       responses in one cycle, and in consecutive cycles in either order.
     - Sections 7.5 and 9.2 and rule R9: jobs k + 1 and k + 2 FLUSHED in every
       round, job k WRITE_ERROR in session 1, HEAD and CPL_COUNT at k + 3.
       ERROR is WRITE_ERROR in session 0. In session 1 it is READ_ERROR when
       job k + 1's fault halted the session first (R9), WRITE_ERROR when both
       responses share a cycle or job k's comes first, and either when job
       k + 1's comes one cycle ahead.
   * - ``abort_two_faults``
     - Rounds of three jobs of one SB. Job k's completion write and job
       k + 2's first source row take SLVERR and are held, while job k + 1
       waits for job k's completion, so the ABORT's first job is k + 1. The
       pairs of ABORT offset and read lead are (0, 0), (−1, 0), (1, 0),
       (0, 1), (0, 2), (1, 1) and (2, 2), with the ABORT's offset counted
       from the write response and the read released that many cycles ahead
       of it.
     - Rule R8 and sections 7.5, 9.2 and 9.3: jobs k + 1 and k + 2 FLUSHED in
       every round, because job k's completion fault flushes every later job
       whatever came first. ERROR exactly WRITE_ERROR when all three meet in
       one cycle, WRITE_ERROR or ABORTED with the ABORT one cycle off, and
       WRITE_ERROR or READ_ERROR with the read ahead. HEAD and CPL_COUNT at
       k + 3, IRQ_PENDING.ERROR set.
   * - ``resume_beside_fault``
     - Rounds of three jobs of one SB. Job k's first record burst takes
       SLVERR and is held. Job k + 1's first source row takes SLVERR and
       halts the session with READ_ERROR. RESUME is then written well before
       job k's response, at −2 to 2 from it, and after it.
     - The rule on RESUME beside a fault of a job that was not killed: job k
       WRITE_ERROR, jobs k + 1 and k + 2 FLUSHED in every round. STATUS ends
       IDLE with READ_ERROR when the fault comes first or in the RESUME's
       cycle, and HALTED with WRITE_ERROR when the RESUME comes well before.
       Either at −2, −1, 1 and 2. HEAD and CPL_COUNT at k + 3.
   * - ``bad_desc_recoded_by_older_fault``
     - Rounds of jobs of one SB in session 0. Job k's first source row,
       first record burst or completion write takes SLVERR, held by the
       memory. The descriptor behind it, at k + 1 or at k + 2 behind a valid
       job, breaks one validation rule (a different one in each round) and
       halts the session with BAD_DESCRIPTOR while the response is held. A
       valid job is rung behind the invalid one. One round writes ABORT and
       one writes RESUME after the halt and before the release. Session 1
       runs one job in each round.
     - Sections 5.3, 7.5 and 9.2 and rules R9 and R18. Before the release:
       HALTED with BAD_DESCRIPTOR, HEAD just past the invalid job, CPL_COUNT
       at k and the response still held. After it: job k READ_ERROR or
       WRITE_ERROR, or its record exact after the completion write fault,
       every later admitted job FLUSHED in index order, the invalid one with
       RECORDS 0 and no record written, and ERROR still BAD_DESCRIPTOR. The
       ABORT is ignored. After the early RESUME the job behind is admitted
       and FLUSHED, and the session halts again with READ_ERROR. Otherwise
       the job behind runs only after RESUME, with exact records. Session 1
       ends IDLE with ERROR 0, IRQ_PENDING.ERROR clear and its record exact,
       and no other interrupt line rises.
   * - ``abort_beside_killed_fault``
     - Rounds of three jobs of one SB in session 0. Job k's read fault halts
       the session while job k + 1's first source row is held with SLVERR.
       After RESUME job k + 2 is admitted with its first source row held.
       Job k + 1's response is released and ABORT written at −4 to 4, 6, 8,
       12, 16 and 24 cycles from it.
     - Rules R7 and R8 and section 9.3: the late fault changes nothing, STATE
       HALTED with ABORTED, job k READ_ERROR, job k + 1 FLUSHED, HEAD and
       CPL_COUNT at k + 3. Job k + 2 FLUSHED with the ABORT at −4 to −2, and
       FLUSHED or ABORTED from −1 on.
   * - ``bad_fetch_beside_fault``
     - Rounds in session 0. Job k's first record burst (offsets −6 to 6) or
       first source row (−6, −4, −3, 1, 2, 4 and 6) takes SLVERR, held by the
       memory, and the fetch of the invalid descriptor k + 1 is held as well.
       The fetch's first beat is released at the offset from job k's fault.
       Session 1 runs one job in each round.
     - Sections 7.5, 9.2 and 9.3 and rule R9. Job k always has its own
       code, and once HALTED and session 1's job has completed, the session
       must bring CPL_COUNT to HEAD within 4,458 cycles without RESUME.
       Three outcomes are allowed, each tied to
       HEAD, STATE, ERROR and slot k + 1: HEAD at k + 1, ERROR job k's code
       and slot k + 1 untouched, or HEAD at k + 2 and job k + 1 FLUSHED with
       ERROR either BAD_DESCRIPTOR or job k's code. After RESUME the first
       ends HALTED with job k + 1 BAD_DESCRIPTOR and the other two end IDLE
       with ERROR unchanged. Session 1 ends IDLE with ERROR 0.

The read error of ``fault_order_two_jobs`` and ``abort_two_faults`` uses the
R channel, so it can share a cycle with a write response. Two write
responses cannot, so the completion and record write errors of session 0
come one cycle apart at the nearest. Job k + 1 of session 0 is flushed with
a record whose write took an error response, which the model's record check
exempts (section 5.5 of ``interface.rst``).

The first four cases were run through ``make test-top-<case> JOBS=2`` on the
default build (line and user coverage), two at a time, with seed 1 and the
scheduling reference on. Each passed on the design of that time, before the
coarse SAD rows registered their inputs, and no check of
``tb_mme_cross_check`` (section 5.11) fired, as the following table gives.
The wall time is the simulator's own.

.. list-table::
   :header-rows: 1
   :widths: 30 16 14 40

   * - Case
     - Cycles
     - Wall time
     - Result
   * - ``late_completion_fault_idle``
     - 141,141
     - 23 s
     - Passes, longest job-end hold 2 cycles (session 31)
   * - ``fault_order_two_jobs``
     - 64,271
     - 11 s
     - Passes, longest job-end hold 4 cycles (session 1)
   * - ``abort_two_faults``
     - 53,032
     - 10 s
     - Passes, no job-end held
   * - ``resume_beside_fault``
     - 55,294
     - 10 s
     - Passes, longest job-end hold 3 cycles (session 0)
   * - ``bad_desc_recoded_by_older_fault``
     - 87,089
     - 15 s
     - Passes, longest job-end hold 2 cycles (session 0)

``bad_desc_recoded_by_older_fault`` was run the same way, alone, on the RTL of
commit ``e2dedca``, after the other four. It releases the older fault only
once the invalid descriptor has halted the session, so it relies on the
engine fetching ahead as well. The race of an older fault with the admission
of the invalid descriptor is run at the top level by
``bad_fetch_beside_fault`` (below). Section 9.2 of
``interface.rst`` gives its outcome: the invalid descriptor is either admitted
before the fault is taken and completes FLUSHED, or discarded and fetched again
after RESUME, when it halts the session with BAD_DESCRIPTOR. The descriptor
engine's unit test drives that race (section 5.7).

``abort_beside_killed_fault`` and ``bad_fetch_beside_fault`` were run
through ``make test-top-<case> JOBS=2`` on the default build.
``abort_beside_killed_fault`` passes in 25,763 cycles. Job k + 2 completed
FLUSHED up to the offset of 12 cycles and ABORTED at 16 and 24, and no
command waited, so it puts back no ABORT.

The time-out of ``bad_fetch_beside_fault`` is 4,458 cycles. It adds the 33
cycles in which a flushed job-end leaves the descriptor engine and the 8 in
which the result writer issues its completion (section 9.1 of
``interface.rst``), one SB period of the search rate target (4,387 cycles,
section 12) for the pipeline between them, which has no bound of its own, and
the test memory's longest write latency of 30 cycles. Job k + 1's job-end
passes the pipeline behind the SB of session 1's job (section 9.3 of
``interface.rst``), so the time-out starts once that job's completion is
counted, after the read of STATUS that shows HALTED. The case ran 191,759
cycles and passes. Record faults at −6 and −5 and the read fault at −6 gave
ERROR BAD_DESCRIPTOR, record faults at −4 to −1 and read faults at −4 and −3
job k's code, all with job k + 1 FLUSHED, and at the other offsets the fetch
was discarded. Job k + 1's FLUSHED completion was counted 15 to 30 cycles
after the start of the time-out. The wait behind session 1's SB is listed in
``known_issues.rst`` section 3.3.

5.11 Checks across units
------------------------

On the present RTL the checks of section 1.3 run in every top-level case.
In the 57 short cases of ``make test`` on commit ``29289c4`` (the RTL of
commit ``b0547ec``) no check fired and the longest hold was 4 cycles
(``fault_order_two_jobs``, session 1). In every case of ``make accept``,
``make fairness`` and ``make isolation`` on commit ``b0547ec`` no check
fired and no job-end was held for a fault. The table and the paragraphs
below come from the first runs, on the RTL before the fault order changes
of ``architecture.rst`` section 8.

The checks were run on that earlier RTL in all 53 short
top-level cases, each through ``make test-top-<case> JOBS=2`` with seed 1, two
cases at a time, with line and user coverage and the scheduling reference on.
Every case passes and no check fires. No job-end waited for a fault in 51 of
them. ``late_faults`` held a job-end of session 1 for 2 cycles and
``abort_fault_same_job`` one of session 1 for 3 cycles, the longest hold of
these runs. The following table gives the cases with faults and commands.

.. list-table::
   :header-rows: 1
   :widths: 34 10 18 38

   * - Case
     - Result
     - Job-end hold max
     - Seen by the checks
   * - ``smoke``
     - passes
     - 0
     - 1 completion, 9 result and 40 averaged writes
   * - ``fault``
     - passes
     - 0
     - 6 completions, 30 result writes, 1 read fault
   * - ``write_fault``
     - passes
     - 0
     - 9 completions, 39 result and 80 averaged writes
   * - ``completion_write_fault``
     - passes
     - 0
     - 3 completions, 15 result writes
   * - ``late_faults``
     - passes
     - 2 (session 1)
     - 4 completions, 30 result writes, 1 read fault
   * - ``late_fault_killed_job``
     - passes
     - 0
     - 9 completions, 17 result writes, 2 read faults
   * - ``late_fault_two_resumes``
     - passes
     - 0
     - 6 completions, 8 result writes, 3 read faults
   * - ``abort_fault_same_job``
     - passes
     - 3 (session 1)
     - 138 completions, 184 result writes, 13 read faults
   * - ``commands_every_state``
     - passes
     - 0
     - 3 completions, 5 result writes
   * - ``read_write_responses``
     - passes
     - 0
     - 10 completions, 18 result and 48 averaged writes, 6 read faults
   * - ``session_reset_backpressure``
     - passes
     - 0
     - 2 completions, 24 result writes

``completion_write_fault_race`` (``make test-top-completion_write_fault_race
JOBS=2``) passes with the checks as well, with 131 completions, 5 read faults
and a job-end hold of at most 3 cycles (session 1). Its next job's job-end
waits for the held completion response of job k through the result writer's
own write count, which is not a fault hold. The long cases of ``make
accept``, ``make fairness`` and ``make isolation`` were not run with these
checks on that RTL.

Each check was shown to fire once on a broken premise. The following table
gives the deliberate test bugs used, each a one-line change applied by ``make
cross-check-bugs`` to its own copy of the repository and never to the design.
The target reads them from ``dv/tb/cross_bugs.txt``, runs the case on the
copy without coverage and fails unless the named assertion fires. The line
numbers are those of the RTL before the fault order changes, and the
target finds the old text wherever it stands. The target was run on that
RTL and again on the present RTL, where each of the five assertions fired
on its bug (9 min 13 s in all, ``JOBS=3``, beside other test runs).

.. list-table::
   :header-rows: 1
   :widths: 18 24 18 14 26

   * - File and line
     - Old text
     - New text
     - Case
     - Assertion fired
   * - ``rtl/desc/mme_desc.sv`` 191
     - ``assign fault_ready_o = !fault_valid_q || (fault_fire_choice[0] &&
       fault_fire_choice[1]);``
     - ``assign fault_ready_o = 1'b1;``
     - ``abort_fault_same_job``
     - ``a_cross_fault_register`` at cycle 18,514, a fault of session 0 in
       the register not acted on
   * - ``rtl/result/mme_result.sv`` 307
     - ``end else if (!pending && cpl_base_ok_q && (end_silent ||
       !fault_hold)) begin``
     - ``end else if (cpl_base_ok_q && (end_silent || !fault_hold)) begin``
     - ``smoke``
     - ``a_cross_writes_answered`` at cycle 17,931, completion of session 0
       job 0 with 2 record writes unanswered
   * - ``rtl/axi_port/mme_axi_fault.sv`` 81
     - ``if (completion) return 1'b0;``
     - ``if (completion || !write) return 1'b0;``
     - ``read_write_responses``
     - ``a_cross_read_fault_order`` at cycle 2,662, a read fault of session 2
       job 0 taken 38 cycles after its completion
   * - ``dv/tb/tb_mme_cross_check.sv`` 603
     - ``.end_wait_i (u_result.tok_state_q == u_result.TokEndWait),``
     - ``.end_wait_i (u_result.tok_state_q == 3'd2),``
     - ``smoke``
     - ``a_cross_hold_seen`` at cycle 17,987, the completion of session 0
       job 0 with no wait end seen
   * - ``dv/tb/tb_mme_cross_check.sv`` 604
     - ``.end_ready_i (u_result.end_wait_q == 2'(u_result.EndWaitCycles) &&
       !u_result.pending &&``
     - ``.end_ready_i (u_result.end_wait_q == 2'd2 && !u_result.pending &&``
     - ``smoke``
     - ``a_cross_hold_exit`` at cycle 17,987, the wait left where the
       measure expected it to stay

The third bug did not fire in ``fault``, whose one read fault kills a job
that has not completed. The clause of ``a_cross_writes_answered`` for a write
requested after its job's completion has no deliberate bug of its own,
because the bug of the second row trips the answered-writes clause first.
``a_cross_ledger`` checks the testbench's own counts and has none either.
The last two rows change the bind statement of the testbench and not the
design. They stand for a result writer whose wait state or wait count no
longer has the code that the measure assumes. The first of them also fires
``a_cross_hold_exit`` from cycle 8,855, and the second also fires
``a_cross_hold_seen``. Each was applied by hand to its own copy and
``smoke`` was run on it without coverage, as the target does, and the
target as a whole was not rerun after they were added. The second row's bug
would trip ``a_cross_hold_exit`` as well, and on the present RTL its copy
still stopped on ``a_cross_writes_answered`` at cycle 17,932.

5.12 Region edges in the model self-test
----------------------------------------

The model self-test (``make test-model``, ``dv/model/test_model.py``)
checks the regions of ``interface.rst`` section 6.6 on real searches of the
model. In the source frames of ``test_region_edges`` every 8×8 block is
predicted from a smooth reference along its own eighth-pel vector with the
job's filter. Each SB is laid out in one of four ways: as a whole, as four
quadrants whose outer sides or whose sides toward the other quadrants are
marked, or as 16 blocks of 16×16 samples. Each such part moves by a full-pel
base on the 4-pel coarse grid, and its border blocks on the marked sides
move a further 4 pel (1 pel for a 16×16 block) outward plus 0 to 7/8 pel.
The winners of those blocks thus lie on the edge of the square of A, Bq, K0
or K1, and their 8-tap windows reach the edge of its region. Four frames
(192×192, 192×128, 136×80 with a partial SB column and row, and 128×192)
cover the four filter families, both bit depths and the quarter-pel stop.

For every valid partition the test takes the integer result and every
fractional candidate from the model's own search. It fails when the 8-tap
windows of the final vector or of any candidate leave the region of a
center whose square holds the integer result, or when no square holds it.
The centers come from the model's functions, which the self-test compares
with its own reading of the rule elsewhere. A window that starts on the
first column or row of such a region, or ends on its last, is counted as a
hit of that edge. The run fails when an edge of a region kind has fewer than
36 hits by final vectors or fewer than 360 by candidates. The following
table gives the hits of the present model.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Region
     - Left
     - Right
     - Top
     - Bottom
   * - A, final vectors
     - 49
     - 54
     - 51
     - 62
   * - Bq, final vectors
     - 68
     - 124
     - 58
     - 89
   * - K0 and K1, final vectors
     - 121
     - 154
     - 146
     - 128
   * - A, candidates
     - 877
     - 917
     - 1,116
     - 1,109
   * - Bq, candidates
     - 1,389
     - 2,077
     - 1,560
     - 1,519
   * - K0 and K1, candidates
     - 2,399
     - 3,350
     - 2,808
     - 2,846

``test_large_frame_vs_brute`` compares every record of a 136×80 frame of the
same kind (10-bit, sharp family, RANGE_X = 12, RANGE_Y = 9) with the
brute-force search of the self-test under the block rule. Its third SB column
is 8 samples wide and its second SB row 16 rows high. Every partition
matches.

With both tests ``make test-model`` passes 4,231 checks with none failing
and took 15.7 s to 19.9 s of wall time on a loaded machine, against 9.2 s
before they were added (12.3 s under the same load). The brute-force
comparison takes about 4 s of that and the region test about 2 s.

5.13 ABORT put back
-------------------

``abort_put_back`` is a short case in which an ABORT waits behind a RESUME
for a fault of its session and is then put back into the command register
(``architecture.rst`` section 8.2). It uses the race commands of section
5.10. Each round rings three jobs of one SB in session 0 and one job in
session 1. Every record burst of job k takes SLVERR with its response held.
A held source read error of job k + 1 halts the session with READ_ERROR
while job k still runs. In the rounds with a read offset, job k + 2's read
error halts it instead, and job k + 1's own read error is held as well. Job
k's first record response is then released at offset 0, its second at the
tail offset and job k + 1's read error at the read offset. RESUME is written
with its access phase at −2, so that its PREADY comes one cycle after the
response and it waits for the fault from its first cycle. ABORT follows with
its access phase at 4, 5, 6 or 8. The CMD write takes three wait states, so
4 is the earliest access phase the testbench can give it. The six pairs of
tail and read offset are (1, none), (2, none), (1, 1), (2, 1), (3, 1) and
(2, −1), and each pair is run with every ABORT offset, 24 rounds in all.

The case checks the following in every round, from ``interface.rst``
sections 4.3, 9.2 and 9.3 and rules R7, R8 and R18. Job k's fault is raised
before the RESUME's write completes, so it is taken in HALTED. It gives job k
WRITE_ERROR and every later job FLUSHED and leaves ERROR at READ_ERROR. The
RESUME then takes effect and the ABORT, taking effect after it in the order
of the writes, halts the session again. Every job is already killed, so the
codes do not depend on whether job k's completion was issued before the
ABORT took effect (R7).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Required value
   * - STATE and ERROR
     - HALTED with ABORTED
   * - Job codes
     - Job k WRITE_ERROR, jobs k + 1 and k + 2 FLUSHED, each with ERROR
       read in the same ``outcome`` command
   * - HEAD and CPL_COUNT
     - k + 3
   * - IRQ_PENDING
     - COMPLETION and ERROR set, after both were cleared at the first halt
   * - Records
     - Job k's record exempt (its write took WRITE_ERROR), none of the
       killed jobs, session 1's record exact
   * - Session 1
     - IDLE with ERROR 0 and IRQ_PENDING.ERROR clear, no interrupt line
       other than those of sessions 0 and 1 raised

``make test-top-abort_put_back JOBS=2`` was run on the default build (line
and user coverage) with seed 1 and the scheduling reference on. It passes
in 264,040 cycles, 52.8 s of simulator wall time and 58.6 s for the make
target, and no check of section 1.3 fires. An ABORT was put back in 5 of the
24 rounds, each with the ABORT's access phase at 4, with the pairs (2, none),
(1, 1), (2, 1), (3, 1) and (2, −1). Each was put back 5 cycles after the
session's last fault, after a wait of 4 cycles. None was put back with a
later ABORT, or with the second record response one cycle after the first
and no read error. The run printed the following figures.

.. code-block:: text

   command wait max 8 cycles (session 0, RESUME)
   command put back max 5 cycles after the last fault (session 0)
   commands put back: 5 ABORT, 24 RESUME
   ABORT put back max 5 cycles after the last fault (session 0)

A put-back ABORT therefore widened the race of rule R7 by at most 5 cycles
in this case. An earlier form of the case, with the RESUME's access phase one
cycle after the response and the ABORT 6 to 8 cycles after the RESUME's,
put back no ABORT in 15 rounds and failed on the ``+abort_put_back`` check.

The put-back rounds lie at the earliest ABORT offset the APB timing allows,
so a change of one or two cycles in the command or fault path can leave the
case without a put-back. The case then fails, as it must, and its offsets
have to be found again. The rounds do not accept STATE IDLE, which section
4.3 would give to an ABORT written after the session had gone IDLE. By
reasoning, the three completions that follow job k's fault, each issued
after the write response of the one before, are not all written by the
latest ABORT, 11 cycles after job k's first response, but no check shows
it.

5.14 Records of faulted jobs
----------------------------

``fault``, ``irq_sessions`` and ``write_fault`` expect every record of their
faulted jobs, and the record check of section 5.7 reads them all. The
following table gives the records read in one run of each case (``make
test-top-<case>``, seed 1, line and user coverage on) on the RTL of commit
``d49665a``, taken from the ``FAULTED`` lines of the check. The runs took
14 s, 13 s and 21 s of wall time, beside two layouts and other test runs.

.. list-table::
   :header-rows: 1
   :widths: 16 36 12 12 12 12

   * - Case
     - Faulted jobs
     - Records read
     - Whole and exact
     - Untouched
     - Exempt
   * - ``fault``
     - ABORTED, READ_ERROR, FLUSHED, BAD_DESCRIPTOR
     - 20 of 20
     - 0
     - 20
     - 0
   * - ``irq_sessions``
     - READ_ERROR, two BAD_DESCRIPTOR
     - 3 of 3
     - 0
     - 3
     - 0
   * - ``write_fault``
     - Two WRITE_ERROR, WINDOW_FAULT, three FLUSHED, one killed by a
       session reset
     - 25 of 25
     - 1
     - 21
     - 3

No faulted job of ``fault`` or ``irq_sessions`` started a record, so each
completion carried RECORDS 0 and the memory held none of the records. In
``write_fault`` the job with the failed record of session 0 reported RECORDS
2, with SB 0 whole and exact and SB 1 exempt with 16 of its 24 beats
untouched. The job of session 1 reported RECORDS 1, and its refused record
was exempt. Session 3's job left its completion slot untouched and its record
with 16 of 24 beats untouched, and the record was exempt by the session reset
rule. The record check as it stood before the session reset rule, run on the
same memory image, fails that record on 60 partition entries. Session 2's
faulted job and the three FLUSHED jobs started no record.

After the change all 61 short top-level cases passed, each run with ``make
test-top-<case>`` two at a time. The two new exemptions were taken in
``write_fault`` only. ``make test-model``, which holds the record check's own
cases, passed 4,160 checks with none failed.

5.15 Job-end hold under a crowd of faults
-----------------------------------------

``hold_crowd`` (``make test-top-hold_crowd``, part of ``make test``) drives
the hold of ``architecture.rst`` section 8.4.1 as far as the testbench
can. The AXI port drains its pending faults in turn over the sessions in
ascending order, so a fault waits for every other session's fault that is
pending when the turn reaches that session before it comes back to its own.
In each round a target session's job k, with an averaged writeback and no
search, waits in the source unit for its last averaged row, and the first
source row of its job k + 1 is held with SLVERR. The sessions that follow
the target in the turn form the crowd, in this order.

* Writers have each run one job whose completion write takes SLVERR. The
  completion rings of all 32 sessions are moved to windows side by side
  above session 31's region, so that one hold catches exactly these writes.
* Readers have one SB each behind the target's, with the first source row
  held with SLVERR.
* Fetchers, in the last three rounds, have their descriptor window closed
  for reads and are rung, or resumed, under QUIESCE.

From one cycle of the race the writers' responses come one a cycle in
session order and the read bursts of the target and the readers one every
other cycle. The target's averaged row is released 8 to 13 cycles earlier,
so that job k's job-end reaches its wait while job k + 1's fault is pending,
and QUIESCE is cleared 6 to 14 cycles earlier in the fetcher rounds. ABORT
and RESUME of writers are written every six cycles during the hold, and the
last writers are rung for one more job once every writer's fault is raised.

Each round checks job k's completion and averaged rows, job k + 1's
READ_ERROR, the target's HEAD, STATE and ERROR, each reader's READ_ERROR,
each fetcher's WINDOW_FAULT with HEAD and CPL_COUNT unchanged and its
completion slot untouched, and each writer's CPL_COUNT, HEAD and ERROR and
its next job. Every ABORT's write ends after its writer's fault is raised,
so the writer's ERROR must be WRITE_ERROR (rule R8). The case runs with
``+hold_min=16`` and fails when its longest checked hold is shorter than the
16 writers of its largest crowd. The following table gives the checked hold
of each round in one run (seed 1, line and user coverage, 20 s of
simulation). The averaged row column gives the release of the target's
averaged row in cycles from the writers' first response.

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 10 16 12 14 18

   * - Target
     - Writers
     - Readers
     - Fetchers
     - Averaged row
     - CMD writes
     - Hold
     - Bound
   * - 0
     - 4
     - 1
     - 0
     - −12
     - 1
     - 7
     - 189
   * - 0
     - 8
     - 2
     - 0
     - −12
     - 2
     - 13
     - 193
   * - 0
     - 12
     - 2
     - 0
     - −12
     - 2
     - 18
     - 193
   * - 0
     - 16
     - 2
     - 0
     - −13
     - 3
     - not held
     -
   * - 0
     - 16
     - 2
     - 0
     - −12
     - 3
     - 23
     - 197
   * - 0
     - 16
     - 2
     - 0
     - −11
     - 3
     - 21
     - 197
   * - 0
     - 16
     - 2
     - 0
     - −10
     - 3
     - 21
     - 197
   * - 0
     - 16
     - 2
     - 0
     - −8
     - 3
     - 19
     - 197
   * - 31
     - 16
     - 2
     - 0
     - −12
     - 3
     - 23
     - 197
   * - 31
     - 16
     - 2
     - 0
     - −12
     - 0
     - 20
     - 185
   * - 0
     - 16
     - 2
     - 13
     - −12
     - 0
     - 22
     - 185
   * - 0
     - 16
     - 2
     - 13
     - −12
     - 0
     - 22
     - 185
   * - 0
     - 16
     - 2
     - 13
     - −12
     - 0
     - 22
     - 185

The run checked 12 holds and left none unchecked. The longest was 23 cycles
against a bound of 197 (ratio 0.117), and 22 cycles against 185 without a
CMD write. A hold of the largest crowd is the 16 writers' faults, the two
readers' faults, at most two fetchers' faults and then the target's own
fault and one cycle. In a trial run with the target between the writers
(session 8), its hold was 9 and 10 cycles, its turn coming after the writers
below it only. The CMD writes stopped the engine's fault register for at
most two cycles each and added 4 cycles each to the bound.

Several limits keep the crowd at this size, each seen in a trial run of the
case. The result writer issued no seventeenth write while 16 completion
writes were held, so at most 16 writers take part. The source unit's four
slots held the target's two SBs and two readers, and a third reader's read
was not issued before the release. Descriptor fetches are issued one at a
time, so fetch faults of several sessions cannot be held and released
together, and the fetchers' window faults came 11 cycles apart, of which
only the first two came in time. The testbench's CMD writes are six cycles
apart, where the design allows four. The S + 2 cycles of item 1 of section
8.4.1 need all 31 other sessions' faults pending in their turn, and no case
reaches them.

5.16 Reach of the coarse and reference cache unit tests
-------------------------------------------------------

Coarse search keeps, for each quadrant, the first of its tied offsets in
raster order (lowest dy, then lowest dx). A rule written column-first
(lowest dx, then lowest dy) gives another quadrant vector only where an
offset on a later row and further left ties with that first offset.
``tb_mme_coarse`` counts these quadrants among those it checks, and it fails
below 200 a run. Ten jobs on line planes supply most of them. A line plane
matches the source at every offset (dx, dy) with dx + b dy = c, where b and
c are drawn for each job. b is 1 to 3 in about seven jobs of eight and −1
or −2 otherwise, c is −2 to 2, and the reach is 3 or 4 averaged samples in x
and 1 to 3 in y, so a line holds at least two offsets in range. Source
samples lie a fixed bias from the matching reference samples (1 at 8 bits, 5
at 10 bits), less than half the level step of the plane, so every quadrant
whose window stays inside the frame has a nonzero minimum that every offset
of the line shares. The predictor answers of these jobs come within 400
cycles, to keep the run short. A job with b below zero ties as well, but
there the raster and column-first orders agree.

The same change adds a job that is killed 200 to 600 cycles after its last
SB is handed on, while its job-end waits in the unit behind that SB, because
the line jobs moved the random stream and with it the kill that reached a
held job-end before. The testbench also no longer checks the candidates of
an SB that the kill of the same cycle reaches as it is handed on. Such a
token leaves without the kill, and the next stage applies it
(``architecture.rst`` section 8.1). With seed 3 one SB of job 18 left in the
cycle of its kill, unscanned, and the old check failed on its candidates.

``tb_mme_refcache`` counts the copies whose request was raised while the
copy before ran, or which were accepted at most 2 cycles after that copy's
``copy_block_done``, and it fails below 100 a run. A chain phase at the end
of the test gives most of them. Sessions 24 to 27 each run four jobs
(200 × 140 at 8 bits, 256 × 64 at 10 bits, 100 × 70 at 8 bits and
200 × 140 at 8 bits again), 128 SBs in all, whose tokens arrive one SB of
each session in turn. The refinement model raises each copy request while
the copy before runs and, once that copy has ended, sweeps its slot through
port A while the next copy writes the other slot. Port B reads neither slot
in the chain, because each is written again right after its sweep. The
chain issues no candidate reads, so the pulse cycles of every chain copy are
checked (+275 and +1,107). About one copy in eight is stopped by
``copy_abort`` 8 to 100 cycles before its ``copy_block_done`` is due, with
the next request already held. The abort driver used to count only the
copies that ended with their pulses, and after the two block resets of the
test it would have held ``copy_abort`` over the two copies that followed.
It now counts the copies cut by a reset as well. No abort followed the
resets before the chain was added.

The following table gives the counts of ``make test-coarse`` and ``make
test-refcache`` (seed 1, coverage on) before and after this change, and of
the same simulators run with other seeds.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Count
     - Before
     - After, seed 1
     - After, other seeds
   * - Quadrants tied where a column-first order differs
     - 101
     - 360 (259 from line planes)
     - 256 to 371 (seeds 2 to 7)
   * - Copies requested while the copy before ran or as it ended
     - 5 (the pairs)
     - 132 (5 pairs, 127 in the chain)
     - 135 (seed 2), 132 (seed 3)

Run times were measured with ``JOBS=2`` on the 8-core machine beside two
layout runs, each with the build of the testbench. The runs before the
change were repeated in the same session, with a load average of 6 to 13
throughout. The following table gives the wall time of the make target and
the simulator's own CPU time.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Target
     - Wall before
     - Wall after
     - CPU before
     - CPU after
   * - ``make test-coarse``
     - 44.6 s
     - 49.3 s
     - 25.5 s
     - 31.3 s
   * - ``make test-refcache``
     - 191.0 s
     - 259.0 s
     - 140.1 s
     - 212.6 s

The coarse run now takes 189,472 cycles, against 159,391 before. Line and
branch coverage of each unit, from the data file of its own test, did not
fall. The coarse unit went from 542 to 545 of 548 lines and from 183 to 184
of 184 branches, and the reference cache unit stayed at 738 of 751 lines
and 173 of 174 branches. These figures were read by the figure code of
``dv/tb/cov_report.py`` from each data file alone, because the script as a
whole needs the merged data of ``make test``.

Three deliberate test bugs, each a change of line 480 of
``rtl/coarse/mme_coarse_scan.sv`` applied to a copy of the repository outside
it and never to the design, were run through ``make test-coarse`` on the
copy. The following table gives them.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - New text
     - Testbench
     - Result
   * - ``if (!quad_valid_q || qsad_q[quad] < quad_sad_q[quad] ||
       (qsad_q[quad] == quad_sad_q[quad] && quad_vector.x <
       quad_best_q[quad].x)) begin`` (column-first)
     - this change
     - fails at cycle 373, line job 25, SB 0, quadrant 0: got (−4, 0),
       expected (0, −4)
   * - ``if (!quad_valid_q || qsad_q[quad] <= quad_sad_q[quad]) begin``
       (last tied offset kept)
     - this change
     - fails at cycle 373 with the same quadrant
   * - column-first, as in the first row
     - before this change
     - fails at cycle 19,543, job 16 (a plane of two levels), SB 0,
       quadrant 2

With the quadrant check turned into a count in a further copy, the
column-first bug gave a wrong quadrant vector on exactly the 360 quadrants
that the test counts (259 on line planes), and the bug of the second row on
586 (339 on line planes). That count was taken on the testbench before the
candidate check change above, whose seed 1 stream and counts are the same.
No deliberate bug was run against the reference cache chain.

5.17 Register writes during a run
---------------------------------

``rate_change`` (``make test-top-rate_change``) runs one live session (3,
PRIORITY 4, CAP 0x80, DEPTH 2, RATE 0x0100, BW_DEPTH 3,000) and two VoD
sessions (5 and 6, WEIGHT 1) with 4, 6 and 3 jobs of four SBs each. Its
script waits for the next grant or quantum end of any session and a fixed
delay, and then writes a register (``quantumwait``). A write completes 7 to
8 cycles after the delay, and the next grant is offered about 10 cycles
after a quantum end. The first 16 writes set session 5's WEIGHT,
alternately 4 and 1, 1 or 2 cycles after a quantum end, so that they
complete in the last few cycles before the next grant. The next 17 write session 3's
RATE (0x0040 to 0x0400, 0 twice), its BW_DEPTH (4,000) and session 5's
WEIGHT (0 to 8), 0 to 8 cycles after a quantum end or 0 to 300 cycles after
a grant. The last of them sets RATE to 0, so that the live session's last
SBs do not wait for its bucket.

The case first failed on the design with two grants against the rules,
both of one cause. The scheduler sized a quantum with the WEIGHT that its
pick read a few cycles before the offer, and set the visit's deficit with
the WEIGHT in force at the handshake. In the first instance session 6 ended
a one-SB visit, a write of WEIGHT 4 (from 1) to session 5 completed one
cycle before the grant that started session 5's visit, and that grant was of
1 SB. With WEIGHT 4 the grant would have been of 4 SBs, and with WEIGHT 1
the visit would have ended after its SB. Instead session 5's visit went on
and its next grant, 14 cycles later, was of 3 SBs ahead of session 6. The
scheduler now carries the WEIGHT that sized the quantum to the handshake and
sets the deficit with it, and section 3.5 of ``interface.rst`` gives the
timing it keeps: a grant offered less than 16 cycles after a write may still
follow the values before it, together with the visit it starts.

With that change the reference met an open choice of its own. When the
sizes of both WEIGHTs fit a grant, for example a grant of 1 SB for a job
with one SB left, the reference took the WEIGHT of the newest fitting
decision cycle, which was written one cycle before the offer, and so kept
the visit open where the scheduler had closed it. The reference now takes
the WEIGHT of the newest fitting decision cycle at least ``DecisionLag`` (4)
cycles before the offer, where the scheduler's pick reads it, or of the
oldest fitting cycle when none is that old. This rests on the scheduler's
pipeline depth, so the reference does not check the other choice that
section 3.5 allows.

The following table gives the reference's counts in ``make
test-top-rate_change`` with seed 1 on the present design, which runs
196,110 cycles. Every record and completion equals the model's.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Count
     - ``rate_change``
   * - Grants checked (rule 1, 2, 3)
     - 39 (15, 24, 0)
   * - Configuration changes
     - 37
   * - Grants that were the first after a change
     - 31
   * - Grants that match only a decision before the last change
     - 4
   * - Grants against the rules
     - 0

The scheduler before the change, applied by hand to a copy as a deliberate
test bug and never to the product, fails the case with the present reference,
with 2 grants against the rules of 34 checked.

Before the two changes, each of the other 59 short cases passed with this
reference through ``make test-top-<case>`` with seed 1, two cases at a
time. Together they checked 1,113 grants with none against the rules, and
saw 58 configuration changes. None of their grants matched only a decision
before the last change. After the two changes every short case passes in
``make test``, where each runs the reference.

``make test-sched`` writes the configuration in its last eight random runs,
with the results below. These runs leave out CLASS: when a grant fits both
a live rule and a VoD rule of its session, the reference takes one of them,
and its visit state can then differ from the design's. A CLASS write during
a run is therefore modelled for the buckets only and not checked by any
run.

The following table gives the reference's counts in the eight write runs
of ``make test-sched`` (seed 1, with coverage, as ``make test`` builds it).

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Count
     - Runs 16 to 23
   * - Grants checked
     - 1,020
   * - Configuration changes
     - 841
   * - Grants that were the first after a change
     - 547
   * - Grants that match only a decision before the last change
     - 5
   * - Grants against the rules
     - 0

Five deliberate test bugs, each applied by hand to its own copy of
``mme_sched.sv`` and never to the product, check that the reference sees
writes that take effect late or never. The first three keep one registered
field at the value it had one cycle after reset, and the last two load it
only in the cycle of a grant handshake. The copies were built without coverage, which
draws a different random sequence, and on that sequence the unchanged
design has no grant against the rules in any run.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Deliberate test bug
     - Grants against the rules, runs 0 to 15
     - Grants against the rules, runs 16 to 23
   * - WEIGHT kept from reset (``weight_q``)
     - 0
     - 16 of 994
   * - RATE kept from reset (``rate_q``)
     - 0
     - 85 of 1,095
   * - CAP kept from reset (``cap_q``)
     - 0
     - 166 of 945
   * - WEIGHT taken only at a grant handshake
     - 0
     - 9 of 838
   * - RATE taken only at a grant handshake
     - 0
     - 0 of 864

The last bug is not seen, because the reference lets the buckets refill
with the old RATE until the next grant, as section 3.5 allows, and a grant
decided with the old RATE is accepted when its decision cycle may come
before the write.

5.18 Rectangular partitions
---------------------------

Six short cases and a second acceptance set run RECT jobs at the top level.
Each case compares every record, completion and averaged plane with the
model and runs the model's record check on the memory image, as every other
case does. The record of a RECT job is 1,408 bytes, and the testbench's range
check reads 169 entries at that stride when bit 6 of the job's descriptor
word 0 is set. The AXI memory model checks every burst against the 4 KiB rule
whatever the record size, and the checks across units count record write
requests rather than beats, so neither assumes a record length.

The sources of these cases move every SB by its own vector and each half of
every 16×16 block by up to 3 pel more, split across and down by turns, so
that a rectangle seldom takes its parent's vector. The generator of
``rect_mixed`` fails unless, in the model, at least a fifth of the valid
rectangles of each of its RECT jobs report a vector other than their
parent's. The following table gives the cases.

.. list-table::
   :header-rows: 1
   :widths: 20 48 32

   * - Case
     - Stimulus
     - Checks beyond the records
   * - ``rect_mixed``
     - Two sessions of WEIGHT 1, which alternate SB by SB, each with three
       jobs of 3 or 4 SBs: RECT, clear and RECT in session 0, clear, RECT
       and clear in session 1. The first jobs of the two sessions differ
       only in RECT. The 10-bit RECT job of session 1 has QUARTER_STOP.
     - Both sessions IDLE at the end
   * - ``rect_edges``
     - RECT jobs on frames of 100×40, 136×80, 40×100, 72×24 and 17×16
       samples, 8 and 10 bit, in every family, whose sources are moved by
       up to 40 pel. Rectangles and their children lie half or wholly out
       of frame, and vectors point past the frame edges.
     - None
   * - ``rect_ranges``
     - Eight RECT jobs of 2 SBs with RANGE_X × RANGE_Y of 0×0, 1×1, 2×2,
       0×2, 2×0, 1×2, 2×1 and 64×32, four of them with QUARTER_STOP and
       three of them 10-bit
     - None
   * - ``rect_write_fault``
     - Three sessions run three RECT jobs of 3 SBs each. The second job
       takes SLVERR on beat 30 of the record of SB 1, a window fault from a
       write window whose limit ends before beat 20 of the record of SB 2,
       or DECERR on beat 40 of the record of SB 2, the first beat past the
       4 KiB boundary that this record crosses. A fourth session runs a
       clean RECT job of 6 SBs whose records 2 and 5 cross a 4 KiB boundary.
     - WRITE_ERROR or WINDOW_FAULT, the records before the faulted one
       exact, the faulted one not compared, the third job FLUSHED. The
       memory model keeps the whole window, and a fence fails the run on any
       write beat past the register limit.
   * - ``rect_bw_depth``
     - Three sessions with BW_RATE 0x0400, a full bucket, no window
       partition and a job of 2 SBs: session 0 RECT at BW_DEPTH 3,003,
       session 1 RECT at 3,004 and session 2 RECT clear at 3,003. Once
       sessions 1 and 2 have completed, 300,000 cycles pass and session 0's
       BW_DEPTH is then raised to 3,004.
     - After the wait session 0 is RUNNING with HEAD 1 and CPL_COUNT 0, and
       PERF_SB is 4. Session 0 then completes.
   * - ``rect_abort_reset``
     - Session 1 is aborted and session 3 reset in three rounds each,
       beside session 2. A round puts a RECT job of 2 SBs in the killed
       session, which has WEIGHT 8 and takes it as one quantum, and then
       one in session 2. The command is sent 400, 1,100 or 1,700 cycles
       after session 2's first SB has copied its regions A and B0 to B3.
       After each reset the rings move to fresh slots.
     - ABORTED, or no completion with HEAD and CPL_COUNT at 0 after the
       reset. The copy probe is armed, and each kill must meet session 2's
       block copy (400 cycles) or no copy, and cover no token in integer
       refinement. Session 2's records exact.

The kills of ``rect_abort_reset`` are placed by time. Session 2's first SB
enters integer refinement as the killed session's second SB leaves it, and
fractional search takes about 3,000 cycles, so each kill finds that SB in
fractional search with session 2's SB behind it. The copy probe confirms at
each kill that the killed session has no SB in integer refinement. A copy of
the case with RECT clear, run on the design of release 1.0, passed with
every kill leaving the killed job's first record whole and its second
untouched.

``perf_single_session_rect`` is ``perf_single_session`` with RECT set in
every job, on the same sequences, references, families and QUARTER_STOP
settings. It is a long case. ``make accept`` runs both sets, each even when
the other fails, and prints the average cycles per SB-reference of each
against the specification's limit of 4,387. It fails when either set is
over the limit, fails its records or leaves no measurement.

``rect_late_read_fault`` gives a RECT job of 8 SBs SLVERR on the source
read of its last SB, after its first records were started, with a RECT job
behind it that is FLUSHED. It expects READ_ERROR and the records of the
faulted job by the rules of section 5.14.

With the record size taken from each job, the generator writes the inputs of
the 72 earlier cases byte for byte as before, and the 64 earlier short cases
passed through ``make test-top-<case>`` on the design of release 1.0 with
the changed testbench. The seven RECT cases pass on the RTL of this build,
and both acceptance sets on that of commit ``a05dd5b``
(``known_issues.rst`` section 2), with every record equal to the model's.

The unit testbenches check the rectangles against their own models, as
given below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - RECT checks
   * - ``make test-intref``
     - Vector, SAD, region code and VALID of every rectangle of 51 RECT SBs
       (9,979 results) among RECT-clear SBs, with frames of 200×136, 100×40,
       16×16 and 70×20, ranges of 0, 1×0 and 3×2, kills and a held output.
       A RECT copy of the throughput job must measure the same cycles per SB
       as the RECT-clear one (3,626.0), and the test fails when a rectangle
       region code (A, B, K0 or K1) or an out-of-frame rectangle is never
       checked.
   * - ``make test-frac``
     - The 169 output beats of RECT SBs against the testbench's own model of
       the three candidate items, with RECT and RECT-clear SBs mixed, small
       frames, every range class, QUARTER_STOP, every family and both bit
       depths. It prints the cycles per SB of RECT and RECT-clear SBs with
       and without QUARTER_STOP and fails when a RECT figure is not below
       3,626.0 or a RECT-clear figure differs from release 1.0.
   * - ``make test-result``
     - 44-beat records mixed with 24-beat ones, every entry and the padding,
       a 4 KiB boundary after every beat of both record sizes, a RECT job
       without SEARCH_EN, a write error in the middle burst and window
       faults on the second and later bursts of a 44-beat record, kills in
       the middle of the 169 results, and write-data stalls while the next
       SB refills the slot
   * - ``make test-sched``
     - ``rect_charge``: BW_DEPTH 3,003 with a RECT job and no partition is
       never granted and 3,004 is granted once, with the RECT-clear and
       resident thresholds beside them, and random RECT bits in every random
       run against the reference's 988-beat charge
   * - ``make test-desc``
     - RECT on every job with an odd tag, the stored flag of every token
       against its descriptor (RECT AND SEARCH_EN), validation of bits 7
       and 23, and the RECT that the scheduler saw at each grant against
       every SB of the quantum

5.19 Fetch fault, read limit and doorbell rules
-----------------------------------------------

Four short cases check rules of ``interface.rst`` on a session's descriptor
fetch, its ring counters and its outstanding reads. They use the holds of
section 5.5, the race commands of section 5.10 and the script commands of
the following table, which were added for them.

.. list-table::
   :header-rows: 1
   :widths: 14 34 52

   * - Command
     - Fields
     - Effect
   * - ``watched``
     - Count, count after a refused race write
     - Fails unless the read or write bursts counted in the range of the
       last ``watchr`` or ``watch`` equal the count
   * - ``copy``
     - Source, destination, bytes
     - Copies memory, as software writes a descriptor into a ring slot that
       an earlier job has left
   * - ``outclear``
     - None
     - Starts a new peak of the read bursts outstanding by session, counted
       by the memory model from the address handshake to the last data beat
   * - ``outpeak``
     - Session, limit
     - Fails when the session's peak is above the limit or 0
   * - ``apbwtry``
     - Race cycle, address, data
     - An APB write whose access phase starts at the race cycle and which may
       be refused. ``apbrace`` and ``watched`` then check the value given for
       its outcome.
   * - ``apbrace``
     - Address, mask, value, value after a refused race write
     - Reads a register and fails unless it holds the value for the outcome
   * - ``ringsweep``
     - Address, data, first race cycle, period, span
     - Repeats the write at the period from the first cycle until one is
       accepted, and fails when none is or when the first is

The model's ``run_session`` takes the descriptor fetches that fail, so that
the jobs admitted before such a fetch run to their end and the session halts
with the fetch's code (section 7.5). The following table gives the cases.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Case
     - Stimulus
     - Checks
   * - ``fetch_fault_admitted_job``
     - Session 0 with E = 8 and WEIGHT 8. Job k writes back the averaged
       plane of a 640×64 frame (10 SBs, two quanta) and job k + 1 searches
       one SB. DOORBELL covers both. Job k + 1's fetch is held and answered
       with SLVERR after job k's first source read. A second round does the
       same with CTRL.ENABLE at 0 until the session has halted. RESUME ends
       each round.
     - HALTED with READ_ERROR and HEAD at k + 1, CPL_COUNT at k + 1 within
       100,000 cycles without RESUME, IRQ_PENDING 3, no descriptor read
       before RESUME and one after it, job k's averaged plane and both
       completions from the model, IDLE with ERROR READ_ERROR at the end
   * - ``out_limit_zero``
     - OUT_MIN and session 0's OUT_LIMIT written to 0 and read back, then one
       job of 2 SBs that searches and writes its averaged plane
     - CPL_COUNT at 1 within 200,000 cycles, at most one read burst of the
       session outstanding and at least one, HEAD 1, IDLE, records and
       averaged plane from the model
   * - ``doorbell_as_reset_ends``
     - Session 0 with E = 4 runs one job of one SB whose reference and
       averaged reference reads are held. CMD.RESET is written, the reads are
       released at a race cycle, and DOORBELL = 1 is written every 6 cycles
       from the release plus a phase, in six rounds with phases 0 to 5. Each
       later round resets the idle session and moves its rings first.
     - Every write before the first accepted one refused (the first write of
       the sweep must be), DOORBELL (TAIL) 1 after the accepted write, the
       job fetched from slot 0 and completed, HEAD 1, IDLE, records from the
       model
   * - ``tail_rewind_during_fetch``
     - Session 0 with E = 4 runs jobs 0 to 3. Job 4 is copied into slot 0
       and DOORBELL = 5, the fetch of slot 0 is held 400 cycles, and
       DOORBELL = 4 is written 20 cycles into the hold. DOORBELL = 5 is then
       written again, and the 400-cycle hold is removed. Eleven more rounds
       do the same with the fetch held until a race release and the
       rewinding write's access phase 4 cycles before to 6 cycles after the
       fetch's first beat.
     - After the rewind no descriptor read, HEAD 4, TAIL 4, CPL_COUNT 4 and
       IDLE, then one descriptor read and job 4 completed. In the sweep,
       either the write accepted, HEAD and TAIL at the job's index, and one
       read after the next DOORBELL, or the write refused, HEAD and TAIL one
       past it, and no further read. Records and completions from the model.

Each case was first run through ``make test-top-<case> COVERAGE=0 JOBS=2``,
with seed 1 and the scheduling reference on, on the RTL before the repairs of
the descriptor engine, the register file and the AXI port read limit. Each
failed there, as the following table gives.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Result before the repairs
   * - ``fetch_fault_admitted_job``
     - Fails. In both rounds CPL_COUNT still reads k 100,000 cycles after
       the halt, with HALTED, READ_ERROR and HEAD k + 1, and IRQ_PENDING is
       2. No descriptor is read before RESUME. After RESUME job k completes
       and job k + 1 runs, and every record matches the model.
   * - ``out_limit_zero``
     - Fails. No read burst of the session is issued in 200,000 cycles, not
       even the descriptor fetch. HEAD reads 0 and STATE RUNNING.
   * - ``doorbell_as_reset_ends``
     - Fails in the round of phase 2. Its write at race cycle 82, 15 cycles
       after the last held read beat, is accepted, but TAIL then reads 0
       and the job is never fetched. In phases 0 and 1 the writes at cycles
       80 and 81 are refused and those at 86 and 87 take effect.
   * - ``tail_rewind_during_fetch``
     - Fails in its first part. The held fetch is admitted after the
       rewind, and 1,024 cycles later two more descriptors have been read,
       HEAD reads 6 against TAIL 4 and STATE RUNNING. The next DOORBELL = 5
       is refused, and the session is still RUNNING 262,144 cycles later.

The four cases were run again the same way once the AXI port kept a session
busy while a read of it waits in a park slot. Each failed with the same
result.
