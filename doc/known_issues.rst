.. ============================================================================
.. known_issues.rst : open items, missed targets and measured figures
.. ============================================================================

======================
Moab-ME Known Issues
======================

1 Status
========

Every unit has RTL at full size and ``mme_top`` connects all eleven units.
The block runs end to end, and every top-level case of ``make test`` passes
with every record equal to the reference model's. This page is the one list
of tests that fail, targets that are missed, features and checks that are
not finished, and weaknesses found by review, with a reason for each.

The test runner reads lines of the form ``known-failing: test-<name>`` in
this file and reports such a test as a known failure instead of failing the
run, and ``make formal`` reads ``known-failing: formal-<task>`` the same
way. No such line is present: every test in ``make test`` and every task of
``make formal`` passes. ``make quality`` fails, as section 3.1 gives.

2 Checks and measured figures
=============================

The following table lists what ``make ci`` runs.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Content
   * - ``make lint``
     - Verilator ``-Wall`` and slang ``-Werror`` on every unit and on the top,
       with the waivers of ``lint/waivers.vlt``
   * - ``make test``
     - Every unit testbench, the reference model self-test, and the 30 short
       top-level cases, side by side, with the top-level simulator built
       beside the unit tests
   * - ``make elab``
     - Yosys elaboration of each unit flattened, with no latch, logic loop,
       undriven or multiply driven net, then the whole design read once
       more for latches and the top's own nets checked with the units kept
       as cells
   * - ``make mutants-ci``
     - Every row of ``dv/mutants/table.md`` applied to a copy and run
       against its unit test, with the kill rule of the table
   * - ``make formal-ci``
     - Every task of ``make formal`` (section 3.2), one per core

The following table gives the figures measured so far. Targets are those of
the requirements.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Figure
     - Target
     - Measured
     - Make target
   * - Average cycles per SB-reference, use case 1 (480 SB searches,
       640×360 8-bit and 10-bit sequences, one and three references, every
       family, read latency 100 to 400 cycles, random backpressure)
     - at most 4,387
     - 3,262.6, every record equal to the model's
     - ``make accept``
   * - Read beats per SB, same run
     - none given
     - 713.9
     - ``make accept``
   * - Search quality, use case 4, on the RTL's records of the same run
     - within 4% of the exhaustive search
     - 3 of 8 jobs miss (section 3.1)
     - ``make quality``
   * - VoD shares and live share, use case 2 (2,000 SB searches, three
       load cases)
     - each VoD share within 3%, live up to its cap
     - every VoD share equal to its weighted share in the two runs above the live cap and within 1.5% of it below the cap, live 500 (cap 508)
     - ``make fairness``
   * - Live start after a doorbell, under the condition of the bound
     - at most 40,000 cycles
     - 34,509 cycles, and 31,602 behind the slowest allowed neighbour
     - ``make fairness``
   * - Other sessions beside the rogue, use case 3
     - records identical, throughput within 5%
     - byte-identical, 1.00% slower, rogue halted with the right code after
       each of 8 faults, no beat outside its windows
     - ``make isolation``
   * - Integer refinement cycles per SB, full range
     - about 3,072 in the plan, 3,312 with the quadrant centers
       (``doc/architecture.rst`` section 11)
     - 3,339.1
     - ``make test-intref``
   * - Fractional search cycles per SB, full and quarter stop
     - 3,226 and 2,150 (3,072 and 2,048 plus 5%)
     - 3,112 and 2,088
     - ``make test-frac``
   * - Worst setup slack after synthesis, slow corner, per unit
     - 0 or more at 1,876 ps
     - every unit meets, table in the README
     - ``make synth UNIT=<unit>``
   * - Line and branch coverage of ``rtl/``
     - 90% each
     - 97.6% and 97.9%, on the design before the descriptor engine's slot-read fix
     - ``make coverage``
   * - Mutants killed
     - all but at most two waived and the proved equivalent
     - 26 of 29 killed, 2 waived, 1 equivalent
     - ``make mutants-ci``
   * - Scheduler, descriptor engine and result writer proofs
     - proved
     - every task passes (section 3.2)
     - ``make formal``

3 Open items
============

3.1 Missed targets
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Target
     - Best figure
     - Reason
   * - Search quality: mean SAD of the chosen vectors within 4% of the
       exhaustive ±64 × ±32 search with eighth-pel refinement (use case 4).
       ``make quality`` fails.
     - ``make quality`` on the RTL's records of the acceptance run: testsrc2
       jobs 6.04% (8 bit, frame 3 from 2), 6.35% (10 bit, 3 from 2) and
       8.43% (10 bit, 3 from 0) miss; testsrc2 3.71% and the four
       mandelbrot jobs 0.28%, 0.69%, 0.93% and 0.54% pass
     - Two rules were built and measured. Two whole-SB centers (the first
       design and three variants of it, ``doc/architecture.rst`` section 11)
       left the testsrc2 jobs at 6.3% to 25.3%. The second center chosen per
       32×32 quadrant, now in the specification and the RTL, brings them to
       the figures given here. About half of the remaining excess comes from
       16×16 and 8×8 partitions whose exhaustive best lies more than 12
       samples from every center, most likely the noise checkerboard of
       testsrc2, whose samples change every frame. No choice among the
       candidates reaches them; that would take centers per 16×16 block,
       which the cycle budget of integer refinement does not hold.
   * - Integer refinement at about 3,072 cycles per SB in the plan
     - 3,339.1 cycles (``make test-intref``)
     - The 272-row region copy of the five regions cannot start before the
       checks choose the centers, so it is not hidden, and the four
       quadrant checks add 128 cycles. The pipeline is now bound by integer
       refinement. The block-level target of 4,387 cycles per
       SB-reference is met.
   * - Cover points of the verification plan
     - 355 of 542 testbench and bound bins
     - The short cases do not reach every mode. ``doc/verification.rst``
       section 5.2 lists each hole with its reason or the test that would
       close it. Among them are an ABORT that meets the interpolator busy
       with the aborted session, quanta cut short by an ABORT or a session
       reset, and candidate ties decided by the vertical component.

3.2 Checks not finished
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - Formal proofs (``make formal``)
     - Proved by k-induction with four sessions: the scheduler's safety
       properties and its live bound (depth 12); the VoD wait bound for
       WEIGHT up to 8 at any bandwidth setting (depth 5); quantum ends and
       per-session token order on the descriptor engine (the 32-session
       engine with sessions 4 to 31 idle); completion issue on the result
       writer with the record writer cut out. Two bounded checks from reset
       go with them: the descriptor engine's token order without the
       invariants of its induction (depth 21) and the reset rule of
       section 9.4 on the result writer (depth 12). They found two faults,
       both fixed with a unit test each: a job slot read that met an
       admission into the same slot returned the old job, and a RESET that
       met a completion still waiting for the record writer let it be
       written. The descriptor engine now repeats such a read. The depth of 21 does not reach the same clash on the grant
       path, first reached at about step 20 with its wrong token at about
       step 23; a depth of 25, run once outside ``make formal`` in about 13
       minutes, passes. The proofs are of safety: no job-end or
       completion is duplicated, reordered or skipped, but that each is
       reached is not proved. The pipeline between the two units and the
       record writer are not in any proof. Weights above 8 are not proved;
       a run with every weight did not finish in 25 minutes. The tasks
       run in ``make ci``.
   * - Coverage (``make coverage``)
     - Lines 97.6%, branches 97.9%, toggles 91.8% and cover bins 355 of 542,
       measured on this landing's design before the descriptor engine's
       slot-read fix. A cold run took 50 minutes with ``COV_JOBS=3`` on a
       shared 8-core machine, more than the CI budget on eight cores leaves,
       so it runs by hand and not in CI.
   * - Interpolator code coverage
     - 52.4% of lines and 68.8% of branches, every miss in
       ``mme_interp_pkg.sv``, the only unit below 90% on its own. Not yet
       examined.
   * - Cover group for ties
     - ``cg_tie`` recomputes the coarse ranking, the candidate ranking and
       each partition's integer choice from the testbench memory. Its
       partition choice still follows the two-center rule of the first
       design, so its partition tie bins are sampled on that rule. Ties in
       the fractional steps are not sampled. Bins that the specification
       makes unreachable (BAD_DESCRIPTOR with RECORDS above 0, an invalid
       64×64 partition, an unmapped APB access without PSLVERR) are still
       in the groups. The bound groups connect to unit ports, so a port
       rename breaks the coverage build, not ``make test``.
   * - Use case 2, fair sharing (``make fairness``)
     - The four cases pass, with the figures in the README. In the two runs
       above the cap, the live session rings a job per period faster than
       its cap serves it, so only its first doorbell meets the bound's
       condition (a token and no earlier SB left), and only that start is
       checked against 40,000 cycles. The refill count of design review
       row 10 is an estimate from window-fill beats fetched again, because
       neither a register nor the specification defines a refill.
   * - Synthesis (``make synth``)
     - Every unit is timed before placement and without the flow's
       buffering, which the timing script does not run because it did not
       finish on units with wide ports. ``mme_interp`` takes about 47
       minutes of single-threaded synthesis, because each of its 368 filter
       instances is mapped on its own. Synthesis of the whole ``mme_top``
       has not run (an estimated two hours or more). The timing step times
       the slow corner only.
   * - Layout (``make pnr``)
     - No routed run has finished, so there is no DRC, setup or hold
       figure. ``make pnr-sched`` placed ``mme_sched`` in a 163.8 × 163.8 µm
       die at 25% utilization, with 11,481 pins on adjacent tracks and
       7,130 µm² of cells. The run stopped in clock tree synthesis: the
       tree's insertion delay (223 to 417 ps at the slow corner) makes every
       input-to-flop path fail hold against the 37.5 ps minimum input delay
       of the constraints (worst −379.5 ps at 5,354 endpoints), and hold
       repair reached the flow's buffer limit after 12,117 buffers with
       −326.0 ps left. Flop-to-flop hold was +49.5 ps, and setup after
       repair +7.2 ps on the placement estimate. The run took 50 min 46 s
       at two threads, with timing-driven and routability-driven placement
       off. The port delays need the clock's insertion delay, for example
       through a virtual clock with that latency. ``mme_result`` has not
       been laid out.
   * - Gate-level simulation of a synthesized netlist
     - Not run.
   * - Fractional search unit test against the real interpolator
     - Passes when built by hand with ``dv/unit/frac/tb_rtl_interp.f``
       (3,111.0 cycles per SB at full search, 2,087.0 with quarter stop);
       not part of ``make test``.
   * - Elaboration of the whole flattened design
     - Lowering the whole flattened design for the check passed 5 GB, so
       each unit is checked flattened on its own, and loops that cross a
       unit boundary are left to Verilator in ``make lint``. The largest
       unit check (``frac``) takes 5.6 GB. Read multiplexer inputs for the
       missing words of mapped arrays whose size is not a power of two are
       tied to zero before the check.
   * - Mutant draw
     - Row 5 left the table when its line went with the interpolator
       rewrite, and no row has been drawn in its place. The coarse search
       has no row, so ``make mutants MUTANTS=coarse`` selects none. Row
       10's equivalence proof was not repeated.
   * - Verible formatting (``make format-check``)
     - Applied to coarse, common, desc, interp, intref, refcache, result and
       top, not yet to axi_port, frac, regs, sched and source, and not in
       ``make ci``. 22 statements sit between ``verilog_format: off`` and
       ``on`` comments, because the formatter splits call arguments apart.
       ``verible-verilog-lint`` reports 11 blocking assignments to
       block-local temporaries inside ``always_ff`` in refcache and the
       result writer, which were left as they are.

3.3 Weaknesses found by review
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Effect
   * - Second request of a session at its outstanding-read limit
     - A read whose session is at its limit moves to its client's park slot,
       and the client's next request for another session passes it. A second
       request of the same session behind the parked one still blocks the
       client. Removing this needs one request slot per session or partition
       in the source unit, the reference cache fill and the coarse search.
       Beside a session at its lowest bandwidth rate and outstanding limit,
       the other sessions run 2.87% slower (``make test-top-slow_neighbour``).
   * - Window faults on a shared read client
     - Window-failed reads wait in their client's own four-entry queue and
       return one error beat in each cycle without read data for that
       client. A flood of them from one session therefore slows that
       client's other sessions, and never the other clients. Beside a flood
       of 16-beat window-failed reads, another client's read stream kept
       1,644 of its 1,665 requests in 4,000 cycles (``make test-axi_port``).
   * - Pending fault merge in the AXI port
     - A session holds one pending fault, the oldest job's. A fault can be
       lost only when an older fault of a killed job is still pending across
       a RESUME, the next descriptor fetch and a new failing request.
       Closing it needs kill or RESUME information from the descriptor
       engine in the port.
   * - First live quantum after reset
     - In the fair-share runs the first live quantum after reset came after
       10 VoD SBs and was split 4 + 1 + 3, and in steady state a live
       quantum of 3 follows a VoD quantum of 8 where section 8.2 gives 2 and
       then 1. The long-run share is unaffected. Seen from the SB start trace
       only, not yet traced in the scheduler.
   * - 8-bit reference fills
     - A steady SB takes four beats a row instead of three, because a
       32-byte beat covers a strip pair that is not aligned to the new strips.
   * - Region copy
     - The copy writes one row a cycle, 272 rows, because the partition read
       port returns one 80-sample row a cycle, although the slot storage
       could take two quadrant rows a cycle.
   * - Fractional search lane use
     - Neighbours outside the range still occupy lane cycles and are masked
       at the compare, so no cycles are saved for them.
   * - Source slot storage
     - The slots are held twice, because refinement's four-row read takes
       one copy every cycle. Each bank registers its own write and read
       ports and each 160-bit segment has its own RAM, both needed to meet
       timing before placement, so the slots take 96 register-file macros
       with 32 of every 192 bits unused, and about 5,250 more flops than
       before.
   * - Coarse window storage
     - The window takes 9 register-file macros where 8 would hold it,
       because each 16-sample granule RAM leaves 32 bits of its third macro
       unused, so that no write enable drives a wide mask.
   * - Interpolator window registers
     - Each horizontal line's first register repeats part of the lane's
       input window, about 2,250 flops a lane. Removing it changes the
       latency.
   * - Register block
     - Windows, scheduler settings and RING_LOG2 stay in flops (13,350 flops)
       because the firewall, the scheduler and the ring checks read them
       every cycle. The context RAM uses half the rows of its four 64-row
       macros.
   * - Result writer kill path
     - The worst path of ``mme_result`` runs combinationally from the kill
       input to ``job_done_valid_o`` (+627.7 ps). Withdrawing a completion
       request when its session is reset cost about 23 ps on it.
   * - Unit test reach
     - The coarse unit test sees only 5 quadrant minima tied where a
       column-first order would choose differently. The reference cache
       test copies two SBs back to back only 5 times a run. The fractional
       search test never issues a pair read; pair reads are checked by the
       refinement and reference cache tests. The refinement test's region
       model is its own, so the cache's real pair read meets refinement
       only in the top-level cases. In the model self-test, the region check
       on real searches never reached a region's edge column, which only
       the geometry check covers.
   * - Module length
     - ``mme_frac.sv``, ``mme_coarse.sv`` (601 lines of logic) and
       ``mme_top.sv`` (610, mostly instances) are past the 600-line guide.
       ``mme_intref.sv`` is at 554 lines of logic.
