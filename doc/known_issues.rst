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
run. No such line is present: every test in ``make test`` passes.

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
     - Every unit testbench, the reference model self-test, and the 24 short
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
     - 3,074.8, every record equal to the model's
     - ``make accept``
   * - Read beats per SB, same run
     - none given
     - 713.9
     - ``make accept``
   * - Search quality, use case 4, on the RTL's records of the same run
     - within 4% of the exhaustive search
     - 4 of 8 jobs miss (section 3.1)
     - ``make quality``
   * - VoD shares and live share, use case 2 (2,000 SB searches, three
       load cases)
     - each VoD share within 3%, live up to its cap
     - every VoD share equal to its weighted share, live 500 (cap 508)
     - ``make fairness``
   * - Live start after a doorbell, under the condition of the bound
     - at most 40,000 cycles
     - 33,402 cycles, and 31,784 behind the slowest allowed neighbour
     - ``make fairness``
   * - Other sessions beside the rogue, use case 3
     - records identical, throughput within 5%
     - byte-identical, 1.10% slower, rogue halted with the right code after
       each of 8 faults, no beat outside its windows
     - ``make isolation``
   * - Integer refinement cycles per SB, full range
     - about 3,072
     - 3,100
     - ``make test-intref``
   * - Fractional search cycles per SB, full and quarter stop
     - 3,226 and 2,150 (3,072 and 2,048 plus 5%)
     - 3,112 and 2,088
     - ``make test-frac``
   * - Worst setup slack after synthesis, slow corner, per unit
     - 0 or more at 1,876 ps
     - 7 units meet, 3 miss (section 3.1), table in the README
     - ``make synth UNIT=<unit>``
   * - Line and branch coverage of ``rtl/``
     - 90% each
     - 98.6% and 98.4%, on the design before this landing's unit changes
     - ``make coverage``
   * - Mutants killed
     - all but at most two waived and the proved equivalent
     - 26 of 29 killed, 2 waived, 1 equivalent
     - ``make mutants-ci``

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
       exhaustive ±64 × ±32 search with eighth-pel refinement (use case 4)
     - ``make quality`` on the RTL's records of the acceptance run: testsrc2
       jobs 6.36% (8 bit), 6.72%, 17.50% and 25.27% (10 bit) miss;
       mandelbrot jobs 0.33%, 1.24%, 1.31% and 0.61% pass
     - Both refinement centers are chosen on the 64×64 partition, so small
       partitions of synthetic content with several motions miss vectors
       that a full search finds. In the reference model, a second center
       chosen per 32×32 quadrant from the coarse scan's quadrant minima
       brings the four testsrc2 jobs to 6.04%, 6.35%, 3.71% and 8.43%,
       still missing on three. Most of the remaining excess is in 16×16 and
       8×8 partitions whose best vector lies more than 12 pel from any
       center. Neither rule is in the RTL or the specification yet.
   * - Setup slack of 0 or more at 1,876 ps after synthesis, slow corner
     - ``mme_source`` −11,974.3 ps, ``mme_coarse`` −2,603.6 ps,
       ``mme_regs`` −619.1 ps (``make synth UNIT=<unit>``)
     - Each worst path ends at the write enable of a register-file macro:
       from the read response register through the window or slot write
       decode in ``mme_coarse`` and ``mme_source``, and from the APB address
       through the context RAM write decode in ``mme_regs``. The write
       enable of ``mme_source`` drives its 80 slot macros unbuffered before
       placement. No pipelining has been tried yet. The figures are taken
       without the flow's buffering, which the timing script no longer runs
       because it did not finish on units with wide ports.
   * - Integer refinement at about 3,072 cycles per SB
     - 3,100 cycles (0.9% over)
     - Pipeline drains and handshakes between the candidate checks, the
       region copy and the search. The block-level target of 4,387 cycles
       per SB-reference is met.
   * - Cover points of the verification plan
     - 266 of 463 testbench bins
     - The short cases do not reach every mode. ``doc/verification.rst``
       section 5.2 lists each hole with the test that closes it. The RTL has
       no cover points for quantum end causes, partition eviction, ties, or
       an abort that meets a busy interpolator.

3.2 Checks not finished
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - Formal proofs (``make formal``)
     - The scheduler's safety properties (one quantum at a time, exactly one
       end per grant, grants only to eligible sessions, the live bound of
       one grant) are proved by k-induction at depth 12 with four sessions.
       The video-on-demand wait bound, for weights up to 3 and any bandwidth
       setting, is undecided at depths 12 and 18, so ``make formal`` fails.
       Exactly-once completion through the descriptor engine and the result
       writer is not proved on either side of their interfaces. Not in CI.
   * - Coverage (``make coverage``)
     - Measured on the design before this landing's interpolator, source,
       AXI port, register and scheduler changes, and not since. The whole
       target was run end to end on one unit and one case only, and a cold
       run takes about an hour on a loaded machine, over the half-hour CI
       aim. Not in CI.
   * - Interpolator unit test in the coverage build
     - It stops with ``FAIL lane 0 tag 1b51 missing at cycle 7919`` in the
       coverage build and passes in the normal build with the same seed.
       Seen on the interpolator before its rewrite, and not explained.
   * - Use case 2, fair sharing (``make fairness``)
     - The four cases pass, with the figures in the README. In the two runs
       above the cap, the live session rings a job per period faster than
       its cap serves it, so only its first doorbell meets the bound's
       condition (a token and no earlier SB left), and only that start is
       checked against 40,000 cycles. The refill count of design review
       row 10 is an estimate from window-fill beats fetched again, because
       neither a register nor the specification defines a refill.
   * - Synthesis (``make synth``)
     - ``mme_interp`` is timed only on a netlist assembled from one line
       synthesis and the lane with the line as a black box (+492.1 ps,
       720,400 cells), because hierarchical synthesis of a lane ran past an
       hour, so it has no ``make synth`` figure. Synthesis of the whole
       ``mme_top`` has not run. The timing step times the slow corner only,
       and reads renamed copies of the macro libraries for the fast corner
       of a layout.
   * - Layout (``make pnr``)
     - No routed run has finished, so there is no DRC, setup or hold figure.
   * - Gate-level simulation of a synthesized netlist
     - Not run.
   * - Fractional search unit test against the real interpolator
     - Passes when built by hand with ``dv/unit/frac/tb_rtl_interp.f``
       (3,111.0 cycles per SB at full search); not part of ``make test``.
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
       has no row. Row 10's equivalence proof was not repeated.
   * - Verible formatting
     - Applied to ``rtl/interp`` only.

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
       the other sessions run 2.71% slower (``make test-top-slow_neighbour``).
   * - A window-failed read
     - It waits for room in the two-entry error-beat queue of the read side,
       whose beats reach the client only in cycles without read data for
       that client. Meanwhile the read request pipeline stalls for every
       client.
   * - Pending fault merge in the AXI port
     - A session holds one pending fault, the oldest job's. A fault can be
       lost only when an older fault of a killed job is still pending across
       a RESUME, the next descriptor fetch and a new failing request.
   * - First live quantum after reset
     - In the fair-share runs the first live quantum after reset came after
       10 VoD SBs and was split 4 + 1 + 3, and in steady state a live
       quantum of 3 follows a VoD quantum of 8 where section 8.2 gives 2 and
       then 1. The long-run share is unaffected. Seen from the SB start trace
       only, not yet traced in the scheduler.
   * - 8-bit reference fills
     - A steady SB takes four beats a row instead of three, because a
       32-byte beat covers a strip pair that is not aligned to the new strips.
   * - Fractional search lane use
     - Neighbours outside the range still occupy lane cycles and are masked
       at the compare, so no cycles are saved for them.
   * - Source slot storage
     - The slots are held twice, 80 register-file macros for 20 KiB of
       samples, because refinement's four-row read takes one copy every
       cycle. Returning half rows to fractional search would cut the second
       copy to 20 larger macros.
   * - Interpolator window registers
     - Each horizontal line's first register repeats part of the lane's
       input window, about 2,250 flops a lane. Removing it changes the
       latency.
   * - Register block
     - Windows, scheduler settings and RING_LOG2 stay in flops (13,301 flops)
       because the firewall, the scheduler and the ring checks read them
       every cycle. The context RAM uses half the rows of its four 64-row
       macros. The cells went from 126,674 to 84,195.
   * - Scheduler proof assumptions
     - The proofs hold the configuration constant after reset and take the
       descriptor engine side as abstract, as section 8.6 of the
       specification lists.
   * - Module length
     - ``mme_desc.sv`` and ``mme_frac.sv`` are past the 600-line guide.
