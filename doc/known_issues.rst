.. ============================================================================
.. known_issues.rst : open items, missed targets and measured figures
.. ============================================================================

======================
Moab-ME Known Issues
======================

1 Status
========

Every unit has RTL at full size and ``mme_top`` connects all eleven units.
The block runs end to end: the top-level cases of section 2 pass with every
record equal to the reference model's. This page is the one list of tests
that fail, targets that are missed, features and checks that are not
finished, and weaknesses found by review, with a reason for each.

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
     - Every unit testbench (wrappers, interpolator, integer refinement,
       fractional search, reference cache, source unit, descriptor engine,
       result writer, registers, scheduler, AXI port), the reference model
       self-test, and the short top-level cases (``make top-tests``)
   * - ``make elab``
     - Yosys elaboration of each unit, flattened, with no latch, logic loop,
       undriven or multiply driven net. The interpolator is checked through
       its filter module, which its lanes replicate between registers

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
     - 3,074.5, every record equal to the model's
     - ``make accept``
   * - Read beats per SB, same run
     - none given
     - 713.9
     - ``make accept``
   * - Integer refinement cycles per SB, full range
     - about 3,072
     - 3,100
     - ``make test-intref``
   * - Fractional search cycles per SB, full and quarter stop
     - 3,226 and 2,150 (3,072 and 2,048 plus 5%)
     - 3,112 and 2,088
     - ``make test-frac``
   * - Other sessions' throughput beside a session at its lowest bandwidth
       rate, and live start after its doorbell
     - within 5%, 40,000 cycles
     - 2.75% lower, 17,607 cycles at most
     - ``make test-top-slow_neighbour``
   * - Worst setup slack of ``mme_regs`` after synthesis, slow corner
     - 0 or more at 1,876 ps
     - +469.6 ps
     - ``make synth UNIT=regs``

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
     - testsrc2 8-bit 6.3%; testsrc2 10-bit, three references 6.7%, 17.5%
       and 25.2%; mandelbrot sequences 0.6% to 1.7%. Computed by the
       reference model on the model's own records of the acceptance run,
       which the RTL matches bit for bit.
     - The search refines ±4 full pel around two centers chosen on the
       64×64 partition, so small partitions of synthetic content with
       several motions miss vectors that a full search finds. The sequences
       that miss are printed by ``make quality``, which has not yet been run
       on the RTL's own records.
   * - Integer refinement at about 3,072 cycles per SB
     - 3,100 cycles (0.9% over)
     - Pipeline drains and handshakes between the candidate checks, the
       region copy and the search. The block-level target of 4,387 cycles
       per SB-reference is met.

3.2 Checks not finished
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - Use case 2, fair sharing (``make fairness``)
     - The cases are written but have not been run on the design. The
       scheduler's own testbench meets the shares (``make test-sched``).
       The refill count that design review row 10 asks this run to report is
       not implemented.
   * - Use case 3, isolation (``make isolation``)
     - The case is written but has not been run on the design.
   * - Coverage (``make coverage``)
     - Not implemented. No line, branch or cover point figure exists.
   * - Formal proofs of the scheduler (``dv/formal/sched``)
     - Run by hand, not yet a make target in CI. The safety properties
       (one quantum outstanding, exactly one end per grant, grants only to
       eligible sessions, live bound of one grant) are proved by k-induction
       at depth 20 with four sessions. The video-on-demand wait bound is only
       checked by a bounded model check to depth 30, which cannot reach the
       bound, so it is not proved.
   * - Elaboration of the whole design (``make elab``)
     - Yosys's check of the flattened ``mme_top`` ran past twenty minutes
       without a result, so ``make elab`` checks each unit on its own and the
       interpolator through its filter. Logic loops that cross a unit boundary
       are left to Verilator's UNOPTFLAT warning in ``make lint``, which
       reports none.
   * - Mutants (``make mutants``)
     - Not yet in CI. The table of 30 deliberate test bugs is in
       ``dv/mutants/table.md`` with the results of one full run: 23 killed,
       one proved equivalent with eqy, two waived with reasons, two open
       survivors (row 7, the reference cache's replacement order, which no
       test checks, and row 21, the scheduler after a quantum that ends with
       no SB, where the specification's deficit rule and the RTL must be
       settled first) and two not run (rows 11 and 22, blocked by the source
       unit test). The coarse search has no row yet.
   * - Synthesis (``make synth``)
     - Only ``mme_regs`` has a timing result. ``mme_result`` synthesized but
       its timing run did not finish: static timing stalls on designs with
       the register-file macros. Flat synthesis of ``mme_interp`` ran out of
       memory at 11.8 GB, and hierarchical synthesis did not finish in 45
       minutes. The other units were not run.
   * - Layout (``make pnr``)
     - No routed run has finished, so there is no DRC, setup or hold figure.
   * - Gate-level simulation of a synthesized netlist
     - Not run.
   * - Fractional search unit test against the real interpolator
     - Passes when run by hand with ``dv/unit/frac/tb_rtl_interp.f``; not yet
       part of ``make test``.
   * - Verible formatting
     - Not applied to the RTL.

3.3 Weaknesses found by review
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Effect
   * - RREADY and BREADY drop while the four-entry response fault queue of
       the AXI port is nearly full
     - The specification promises both high outside reset. They stay high
       only while the descriptor engine drains faults, which it does every
       cycle without an APB command. A per-session pending-fault slot would
       remove the queue.
   * - One request port per AXI client
     - A client's request waiting at its session's outstanding-read limit
       blocks that client's later requests for other sessions. The limit's
       programmable minimum keeps a granted session from reaching it at full
       rate. The reference cache fill engine has the same property.
   * - A window-failed request waiting on a full window-fault queue
     - Stalls that side's request pipeline for every client until the
       queue drains.
   * - 8-bit reference fills
     - A steady SB takes four beats a row instead of three, because a
       32-byte beat covers a strip pair that is not aligned to the new strips.
   * - Fractional search lane use
     - Neighbours outside the range still occupy lane cycles and are masked
       at the compare, so no cycles are saved for them.
   * - Interpolator size
     - 368 filters of about 4,400 cells each, about 1.6 million cells for
       the unit. Place and route must go unit by unit or at reduced size.
       ``phase`` and ``family`` each drive 120 filters of a lane and need
       registered per-filter decodes for timing.
   * - Source slot storage for synthesis
     - Each 16 × 640-bit bank maps to ten register-file macros of which a
       quarter of the rows is used, 240 macros in all. Deeper, narrower banks
       would cut this.
   * - Fractional search window registers
     - ``lane_win_q`` (2 × 2,560 bits) is inferred as a memory over 4,096
       bits and will fail the flow's memory-size check. It should be
       declared as a packed array.
   * - Register block size
     - 19,000 flops and 127,000 cells after synthesis, because every session
       context is held in flops.
   * - Live start bound
     - A live session with a token waits behind at most one quantum of 8 SBs
       plus a source slot, about 39,500 cycles at 4,387 cycles per SB, so
       the 40,000-cycle bound holds only while the pipeline runs near its
       measured 3,100 cycles per SB.
   * - Scheduler proof assumptions
     - The proofs hold the configuration constant after reset, and the wait
       bound check assumes weights of at most one and no bandwidth limit.
   * - Module length
     - ``mme_desc.sv`` (748 lines) and ``mme_frac.sv`` (695 lines) are past
       the 600-line guide.
