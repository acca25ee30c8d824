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

This section is filled in from ``make coverage``.
