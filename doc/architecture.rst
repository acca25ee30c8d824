.. ============================================================================
.. architecture.rst : Moab-ME microarchitecture
.. ============================================================================

=========================
Moab-ME Microarchitecture
=========================

1 Overview
==========

Moab-ME is one synchronous block on ``clk_i`` with one active-low
asynchronous reset, released through ``mme_reset_sync``. There is no second
clock domain and no CDC logic. The ports, registers, memory formats and
results are specified in ``interface.rst``, and this document describes how
the block produces them.

Work enters as jobs from 32 session rings. A job is cut into SBs in raster
order, and every SB travels through one in-order pipeline as a token. The
pipeline is shared by all sessions at quantum granularity. Because no stage
reorders tokens and every token carries its own job parameters, a session
can start its next job while the last SBs of the previous one are still in
flight, and no stage looks up per-session job state.

The cycle figures in this document are design budgets derived from the
datapath widths. None of them has been measured.

2 Units
=======

The block is built from eleven units and a top level. Each unit lives in
``rtl/<unit>/`` with its own file list. The units are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Directory
     - Top module
     - Function
   * - regs
     - ``mme_regs``
     - APB4 slave, global registers, 32 session contexts and cost tables,
       doorbells, CPL_COUNT, interrupt lines
   * - desc
     - ``mme_desc``
     - Descriptor rings, fetch and validation, job admission, session
       states, job sequence numbers, kill broadcast
   * - sched
     - ``mme_sched``
     - Quantum grants with live priority under the cap bucket, VoD
       deficit-weighted round robin, tokenless live rotation and bandwidth
       buckets
   * - axi_port
     - ``mme_axi_port``
     - Read and write arbitration, window check, outstanding-read limits, ID
       map, error attribution
   * - refcache
     - ``mme_refcache``
     - Four window partitions, fill engine, edge clamping, region copy and
       region buffers
   * - source
     - ``mme_source``
     - SB fetch into four source slots, 4×4 averaging, averaged writeback
   * - coarse
     - ``mme_coarse``
     - Averaged-plane scan, candidate list, predictor line
   * - intref
     - ``mme_intref``
     - Candidate checks, ±4 refinement around one SB center and one center
       per quadrant, SAD tree for 85 partitions, vector cost
   * - interp
     - ``mme_interp``
     - Two separable 8×8 interpolation lanes, four families, 8 and 10 bit
   * - frac
     - ``mme_frac``
     - Half, quarter and eighth steps for every partition
   * - result
     - ``mme_result``
     - SB records, completions, completion events
   * - top
     - ``mme_top``
     - Unit instances and reset synchronizer

Shared widths, enums and structs are held in ``mme_pkg``. The wrappers
``mme_ram_sp``, ``mme_ram_1r1w``, ``mme_fifo`` and ``mme_reset_sync`` are
placed in ``rtl/common``, and every module includes ``mme_assert.svh``.

3 Token chain
=============

Tokens flow through the units in the order below.

.. code-block:: text

   desc -> refcache -> source -> coarse -> intref -> frac -> result

Every link is a valid/ready stream of ``sb_token_t``. A token carries the
session, the job sequence number, the job parameters (frame size, bit depth,
family, range, LAMBDA, cost table as copied at admission, quarter stop, plane
addresses, tag), the SB position and index, the source slot, the partition,
the region slot, center A, the four quadrant centers and a kill flag.

The reference cache sits first because it owns the window partitions. It
assigns a partition to the session when the session's token enters the
pipeline and starts the fills for that SB at once, so a fill, even a full
refill, runs during the source fetch and coarse search, about two SB periods
before integer refinement needs the window. The partition then rides on the
token. Seeing every token first also tells the cache which partitions are
held by tokens in flight, which it needs to pick a partition to replace.

Every job ends with exactly one job-end token behind its last SB token. A job
without SBs in flight, such as an invalid descriptor or a job killed before
its first grant, sends its job-end token alone. The job-end token passes every
stage without computing and carries the job's status to the result writer,
which writes the completion from it.

Side channels carry the data that does not fit on the token. They are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Channel
     - Use
   * - refcache to intref
     - Window ready for an SB, candidate row reads (64 samples, clamped),
       region copy request and done, region slot reads
   * - refcache to frac
     - Region slot reads, slot release
   * - source to coarse, intref, frac
     - Averaged SB rows, source rows, slot release
   * - intref to coarse
     - Predictor write of the 64×64 integer result
   * - intref to frac, frac to result
     - 85 partition results per searched SB, in index order
   * - frac to interp
     - Two lanes, 15×15 window in, 8×8 prediction out at fixed latency
   * - result to desc and regs
     - Token retire events, job done, completion events
   * - desc to all
     - Kill broadcast

Every RAM-backed read port has a fixed latency of 2 cycles, takes one request
per cycle and has no backpressure.

4 Pipeline and cycle budget
===========================

In the steady state five SBs are in flight. The table below gives the stage
budgets with SB n in integer refinement, for a job at full range.

.. list-table::
   :header-rows: 1
   :widths: 20 10 36 34

   * - Stage
     - SB
     - Budget per SB
     - Main reads
   * - Source fetch
     - n + 2
     - Hidden behind AXI latency
     - None
   * - Coarse search
     - n + 1
     - 561 offsets at one a cycle, about 570 cycles
     - Averaged source SB, averaged reference window
   * - Integer refinement
     - n
     - 5 candidates × 64 rows and 4 quadrant candidates × 32 rows = 448
       cycles, the region copy of 272 rows, then ±4 scans of
       2 × 81 × 16 = 2,592 cycles (section 11)
     - Window partition for the candidates, then own region slot and
       source slot
   * - Fractional search
     - n − 1
     - 24 candidates × 256 blocks / 2 lanes = 3,072 cycles, or 2,048 with
       quarter stop
     - Other region slot and source slot
   * - Result writer
     - n − 2
     - 24 beats
     - None

The pipeline is bound by integer refinement at about 3,340 cycles per SB,
with the region copy of section 11 between its checks and its scans, and
fractional search close behind at about 3,100. The target average is 4,387 cycles
per SB-reference with 100 to 400 cycles of read latency, so about 1,000
cycles remain for handoff bubbles, row starts and memory stalls. Every fetch
for an SB is issued at least one SB period before its data is needed.

The integer array computes 256 absolute differences a cycle. A position is
evaluated four rows at a time, so one source read and one region read of four
rows each feed it, and a 64-row SB takes 16 cycles. The SAD tree adds 8×8
SADs into 16×16, 32×32 and 64×64 SADs, with a register every two adder
levels, so one pass over the positions serves all 85 partitions.

Coarse search of SB n + 1 runs during refinement of SB n. When both belong to
the same job, coarse search holds its candidate list until refinement of SB n
has written its 64×64 result to the predictor line, because SB n is the left
neighbour of SB n + 1, or its above neighbour when the frame is one SB wide.
The wait costs only a few cycles because refinement writes that result as it
finishes.

The interpolator lanes take one 15×15 window each per cycle and return an 8×8
prediction seven cycles later without stalling. Each line of 15 samples (a
row in the horizontal pass, a column in the vertical pass) feeds eight
filters. The line registers every sample with its triple and its own copy of
the decoded filter select, so no select drives more than eight filters. The
taps are recoded at elaboration into radix-8 digits of −4 to 4, so a filter
takes one to four times a sample per digit and sums the digits and one
constant per family and phase in a carry-save tree. The constant carries the
rounding term and the corrections of the negated digits. The horizontal pass
produces 15 rows of 8 samples, each rounded and clipped to the bit depth, and
the vertical pass reduces them to 8 rows.

5 Storage
=========

Every array over 4,096 bits is placed behind ``mme_ram_sp`` or
``mme_ram_1r1w`` so that synthesis maps it to macros. The main storage is
listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 12 46 20

   * - Storage
     - Unit
     - Organization
     - Size
   * - Window partitions
     - refcache
     - 4 partitions, each 256 columns × 144 rows at 2 bytes a sample, kept
       as a ring of 16 strips of 16 columns, each strip tagged with its
       column, band and job sequence number
     - 4 × 72 KiB
   * - Region buffers
     - refcache
     - 2 slots, each one 80×80 region at center A and four 48×48
       regions at the quadrant centers (section 11), 10 bits a sample, read
       4 rows per request
     - 2 × 19,520 bytes
   * - Source slots
     - source
     - 4 slots of 64×64 samples, held in two copies, and the 16×16 averaged
       SB, 10 bits a sample, read 4 rows per request
     - 4 × 10,560 bytes
   * - Averaged reference window
     - coarse
     - 48 × 32 averaged samples, double buffered
     - 2 × 1,920 bytes
   * - Predictor line
     - coarse
     - 32 sessions × 64 SB columns × full-pel vector
     - 4 KiB
   * - Session contexts and cost tables
     - regs
     - 32 × 256-bit context RAM (COST0 to COST3, descriptor and completion
       bases), one write enable per 32-bit word; windows, ring size and
       scheduler settings in flops
     - 1 KiB RAM and about 13,000 flops

A window partition holds, for SB (sx, sy), rows 64 sy − 40 to 64 sy + 103
and the 14 strips from column 64 sx − 80 to 64 sx + 143. Only in-frame
samples are fetched, and every read of a partition clamps its coordinates to
the frame, so edge replication costs no storage or traffic. The regions
of an SB need columns 64 sx − 72 to 64 sx + 135, because a partition's final
integer vector lies within ±4 of a center, its fractional candidates within
7/8 pel of that, and the filter reaches 3 samples left and 4 right. Strips
are 16 columns wide so that every 10-bit fill row starts on a 32-byte
boundary.

The 2 spare strips and the 4 strips freed once the regions of SB n are copied
take the 4 new strips of SB n + 1. At the end of an SB row the same free
strips take the first strips of the next band, so row starts are prefetched.
A strip is valid only for the job sequence number in its tag, so a new job
never reads an earlier job's reference.

Integer refinement checks its five SB candidates and four quadrant
candidates with 64-sample row reads
straight from the partition. It then copies the five regions of the SB
(section 11) into its region slot and releases the partition for fills. From then on
refinement and fractional search read only their own region slot, which
passes with the token from refinement to fractional search. Each partition
thus has one reader and one writer, and it can slide while two SBs are still
being searched.

The source slots are held in two copies, and every write goes to both. A copy
has four banks, one for each value of the row number modulo 4, so that any
four consecutive rows are read in one cycle. Each bank holds its rows of all
four slots, 64 words of 640 bits. Integer refinement reads one copy in every
cycle of its search. Fractional search reads the other copy at most two cycles
in four, and the averaging of a newly fetched SB reads it in the cycles left
free. A bank holds one RAM for each 160-bit segment of its rows, so that a
beat writes whole words and needs no write mask, and it registers its own
copy of every write and read next to its macros. A write lands in the cycle
after the beat is registered, which is always before the averaging reads the
slot. A segment maps to three 64 × 64 register-file macros with 32 bits of
every row unused, so a bank takes 12 macros and both copies 96. Storage of
one slot per bank set would need four times as many macros, each a quarter
full, because refinement's four-row read fixes the width of every slot's
banks.

6 Scheduling and residency
==========================

The scheduler computes an eligibility bit for every session in parallel from
registered state: ENABLE and QUIESCE, the session's runnable SB count
(``sess_avail`` from the descriptor engine), its bandwidth bucket against
the one-SB charge, and for live sessions the cap bucket. The live winner is
found by a priority compare over registered per-session keys, the VoD winner
by a rotating find-first from the round-robin pointer, and the tokenless live
winner by a second rotating find-first. Each selection is registered before
the grant, so no path crosses 32 sessions and an adder in one cycle.

A grant names a session and an SB count. The descriptor engine emits that
many SB tokens of the session's current job and reports the quantum's end
with the number of SBs the source unit accepted. The scheduler charges the
deficit and the cap buckets for accepted SBs only and then issues the next
grant. A quantum ends early when its session halts or is reset or its job
runs out of SBs, so a halted session never holds the engine.

Bandwidth buckets are updated every cycle for all sessions. The charge at
grant is 968 beats per SB and 2,016 more when the session holds no partition,
which the reference cache reports as ``resident[s]``. The charge is the same
for 8-bit jobs. Regulation at grant time keeps granted reads unthrottled, so a
slow session never slows the sessions queued behind it.

The reference cache gives a resident session its own partition again. For a
session without one it takes the least recently used partition that no token
in flight and no outstanding fill uses, and the token waits when all four are
busy.

7 Memory traffic and the firewall
=================================

The AXI port serves four read clients and two write clients. Each request
carries its session and job sequence number. The port checks the whole burst
against the session's four windows at 64-byte granularity in a registered
compare stage, then either issues it or returns ``len + 1`` error beats (a
read) or swallows its data beats (a write) with WINDOW_FAULT. A table indexed
by AXI ID holds the session and job of every outstanding burst, so an error
response is charged to the session and job that caused it and queued to the
descriptor engine as a fault. Per-session counters hold the outstanding reads
against the session's limit and export ``sess_busy[s]`` for the session reset
and STATUS.IDLE.

The port holds one pending fault per session and keeps the fault of the
oldest job when several meet. It keeps no kill state of its own. To avoid
holding a fault that the descriptor engine will drop, while a live job's
fault is merged away behind it, the port reads the engine's killed bit of
each job slot and follows the completions issued. A fault of a killed job,
and a read fault of a job outside the four jobs after the last completion,
is dropped on arrival and emptied from the pending slot when the kill comes
later. A write fault of the job whose completion was issued last is marked
as a completion fault on arrival. Record and averaged writes of a job always
have their responses before its completion is issued, so the mark is exact.

Each read client has its own four-entry queue of window-failed bursts and is
granted only while that queue can take every request it has in the window
check. A failed read therefore holds back only its own client, and its error
beats are returned in that client's cycles without read data.

A client issues a read only when it has reserved space for every beat, so
``m_axi_rready`` and ``m_axi_bready`` stay high. The port parks a read whose
session is at its outstanding limit in a slot of its client, so the client's
next request, for another session, passes it. A second request of the parked
session still holds its client until the first is issued. Every response is counted, whether
its data is used or discarded, so slots and counters are always released.

The traffic of one 10-bit SB is given below. The first five rows make up the
968-beat grant charge.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Transfer
     - Beats
   * - Source SB read
     - 256
   * - 64 new window columns × 144 rows
     - 576
   * - Averaged reference window
     - 96
   * - Averaged SB writeback
     - 16
   * - SB record write
     - 24
   * - Full window refill after a partition change (224 columns × 144 rows)
     - 2,016

8 Jobs, completions and errors
==============================

The descriptor engine keeps TAIL, HEAD and the state of every session. It
fetches descriptors in ring order, validates them, copies the cost table
through the registers' cost read port and admits the job with the next value
of the session's 8-bit job sequence number. The sequence number is never
cleared by a session reset, so traffic of an earlier job or of a reset is
always recognizable. The engine counts the tokens of each session in flight
from its own injections and the result writer's retire events.

Faults reach the descriptor engine from the AXI port as ``fault_t`` records
and as commands from the registers. A fault on a job that is not yet killed,
or an abort, produces a kill broadcast, a one-cycle pulse of ``kill_t``.

The engine has a slot for each of a session's four admitted jobs, indexed by
the sequence number modulo 4, with the job's parameters, a killed bit and
the code its job-end takes. A kill sets the bit of every slot it covers, and
only the admission of the next job into the slot clears it. The bit
therefore outlives RESUME, later kills and the job's completion. A slot holds
one of the four jobs before the next sequence number, so a fault is matched
to a slot only when its sequence number is within that distance. The engine
then takes a fault as follows.

* A fault of a job whose slot is killed is dropped, except a completion
  fault.
* A read or write fault of a job without an issued completion kills that job
  and the later ones.
* A completion fault, or a write fault that reaches the engine after its
  job's completion while the slot holds the job unkilled, halts the session
  and flushes the jobs without an issued completion.
* Any other fault is dropped, which covers read faults of completed jobs and
  the fetch of the next descriptor.

A write fault can reach the engine after its job's completion, because the
port's pending slots drain in turn over the sessions. Descriptor fetch waits
while the port holds a fault of the session, so the job's slot is not
admitted again before that fault has been taken.

.. code-block:: text

   kill_t = { session, seq_first, seq_last, code }

Every stage that holds a token of that session with a sequence number in
``[seq_first, seq_last]`` (compared with ``mme_pkg::seq_in_range``) sets its
kill flag. A job-end token with status OK in that range takes ``code`` when
its sequence number is ``seq_first`` and FLUSHED otherwise. For a session
reset the code is SESSION_RESET, and the result writer writes no completion
for a job-end token with that status or for any job-end token of a session
whose state is RESETTING. Every token of a reset job reaches the result
writer before the session leaves RESETTING, so this suppresses exactly the
completions of the killed jobs. The descriptor engine gives the same codes to
admitted jobs that have no token in the pipeline yet. Their job-ends leave
through the flush path, which the issue stage serves before grants and in
round robin over the sessions. An SB token that waits at the issue stage's
output when its job is killed ends the quantum at once, uncounted, and is
handed on afterwards. A killed SB token is passed on without computing, and the
stage releases its slot, region slot or partition once the outstanding reads
that target it have returned.

The result writer writes one record per searched SB and counts the write
responses of each job. The source unit passes an SB token on only when the SB
is complete in its slot and its averaged writeback has its write response, so
the result writer sees every averaged write of a job completed before the
job-end token. When the job-end token arrives and every write of the job has
its response, it writes the completion, and after that write's response it
signals the registers, which advance CPL_COUNT and set IRQ_PENDING. It
signals the descriptor engine as well.

9 Reset
=======

``rst_ni`` passes through a 3-stage ``mme_reset_sync``, and the synchronized
reset clears every control register of every unit. RAM contents are not
reset. Every RAM location is written before it is read, and the valid bits
and tags that guard them are control state. While the reset is asserted the
register file holds ``apb_pready_o`` low and the AXI port drives no VALID and
no READY, so no transfer is accepted. An APB access in the first cycle after
reset is stalled until the register file is out of reset.

A session reset is handled by the descriptor engine. It sends a kill with
SESSION_RESET, holds the session in RESETTING, and returns it to IDLE when no
token of the session is in flight and ``sess_busy[s]`` is clear. It then
pulses a reset-done to the registers, which clear the session's counters,
ERROR and IRQ_PENDING.

10 Changes after review
=======================

The first version of this architecture was reviewed case by case, and
``design_review.rst`` lists the findings. The changes below depart from that
first version.

#. The region slot and source slot read ports return four rows per read. One
   read a cycle then feeds the 256 absolute differences of the integer array,
   and fractional search fills a 15-row interpolation window in four reads.
#. Live sessions without a cap token are granted in rotation, and only when
   no live session holds a token and no VoD session is eligible. Granting
   them by priority let a busy high-priority live session starve a
   lower-priority one.
#. Responses are discarded only for killed or reset jobs. Discarding every
   response older than the session's current job dropped the data of a
   healthy earlier job still draining.
#. A session reset passes through RESETTING and returns to IDLE only when
   none of its tokens and none of its transactions remain, so its writes
   cannot land after it reads IDLE.
#. The source unit forwards an SB only after the SB's averaged writeback has
   its write response. A later job of the same session that reads that
   averaged plane as its reference therefore never overtakes the write.
#. The reference cache is the first stage after the descriptor engine, so it
   assigns the partition and starts fills as tokens enter the pipeline
   rather than at grant time.
#. A kill is kept as a killed bit in the job's slot until the slot is
   admitted again, instead of a kill range per session in the descriptor
   engine and the AXI port. A later kill that did not touch the range
   replaced it, and a late fault of the first killed jobs then killed a
   healthy job.
#. Flushes are served in round robin over the sessions. Serving the lowest
   session first let kills in low sessions hold back a high session's
   job-ends without a bound.

11 Refinement centers
=====================

Integer refinement searches ±4 full pel around one center A for the whole SB
and around a second center Bq for each 32×32 quadrant q, as section 6.6 of
the interface specification defines. A is the best of c0, c1, LEFT, ABOVE
and ZERO on the 64×64 partition. Bq is the best candidate other than A on
the 32×32 partition of its quadrant, chosen from those five and the
quadrant's own coarse vector Qq. The 32×32, 16×16 and 8×8 partitions of a
quadrant see both squares, and the 64×64 partition sees the square of A.

Two whole-SB centers were tried first. They are usually neighbours, because
both come from the 64×64 ranking, so partitions that move differently from
the SB find nothing within ±4. The table below gives the mean SAD of the
reference model's search, in percent above the exhaustive ±64 × ±32 search
with full eighth-pel refinement, for each variant tried. Every SB of every
sequence was searched, at full range with λ = 64 and the cost table of the
top-level cases. The sequences are 640×360 ffmpeg testsrc2 and mandelbrot
frames (mandelbrot panned 6 and 3 samples a frame and zoomed), generated as
``gen_cases.py`` does, with frame s searched against frame r. The first rows
with frames 3 from 2, 1 and 0 are the acceptance jobs of
``perf_single_session``. The variants are:

* Current: centers A and B are the two best distinct candidates of five by
  64×64 J.
* Separated: the second coarse vector and B are kept at least 9 full pel
  from the first.
* Quadrant candidates: the four quadrant vectors Qq join the five, all nine
  checked on the SB, and A and B are the two best by 64×64 J.
* Sum of minima: nine candidates, and B is the candidate that most lowers
  the sum over the 8×8 partitions of min(J at A, J at the candidate).
* Per-quadrant B, 9 checks: nine candidates checked on the SB, A by 64×64 J,
  and Bq the best other candidate by the J of quadrant q.
* Per-quadrant B by sum of minima: as above, with Bq chosen by the sum of
  minima over the 8×8 partitions of quadrant q.
* Per-quadrant B, chosen: the rule of section 6.6, five candidates checked
  on the SB and Qq on its quadrant only.

The cycle row gives the integer refinement budget per SB with 64 cycles a
whole-SB check, 32 cycles a quadrant check and 16 cycles a whole-SB
position. The quadrant scans cost the same as one whole-SB scan, because a
position of a 32×32 quadrant is a quarter of the samples.

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 10 10 10 10 10

   * - Sequence
     - Current
     - Separated
     - Quadrant candidates
     - Sum of minima
     - Per-quadrant B, 9 checks
     - Per-quadrant B by sum of minima
     - Per-quadrant B, chosen
   * - testsrc2 8-bit, 3 from 2, regular
     - 6.36
     - 6.63
     - 6.36
     - 6.26
     - 6.05
     - 5.59
     - 6.04
   * - testsrc2 10-bit, 3 from 2, sharp
     - 6.72
     - 7.04
     - 6.72
     - 6.65
     - 6.32
     - 5.96
     - 6.35
   * - testsrc2 10-bit, 3 from 1, smooth, quarter stop
     - 17.50
     - 12.36
     - 17.50
     - 6.73
     - 3.83
     - 3.70
     - 3.71
   * - testsrc2 10-bit, 3 from 0, bilinear
     - 25.27
     - 18.10
     - 25.88
     - 14.01
     - 8.71
     - 7.64
     - 8.43
   * - mandelbrot 8-bit, 3 from 2, smooth
     - 0.33
     - 0.31
     - 0.33
     - 0.36
     - 0.28
     - 0.25
     - 0.28
   * - mandelbrot 8-bit, 3 from 1, bilinear, quarter stop
     - 1.24
     - not run
     - not run
     - not run
     - not run
     - not run
     - 0.69
   * - mandelbrot 8-bit, 3 from 0, sharp
     - 1.31
     - not run
     - not run
     - not run
     - not run
     - not run
     - 0.93
   * - mandelbrot 10-bit, 3 from 2, bilinear, quarter stop
     - 0.61
     - not run
     - not run
     - not run
     - not run
     - not run
     - 0.54
   * - testsrc2 8-bit, 9 from 8, regular
     - 5.17
     - 7.48
     - 5.16
     - 3.78
     - 4.70
     - 5.40
     - 4.75
   * - testsrc2 8-bit, 9 from 7, sharp, quarter stop
     - 14.94
     - 10.29
     - 14.88
     - 6.82
     - 4.28
     - 3.91
     - 4.45
   * - testsrc2 8-bit, 9 from 6, smooth
     - 15.60
     - 12.41
     - 15.57
     - 7.18
     - 3.51
     - 3.51
     - 3.62
   * - testsrc2 10-bit, 9 from 8, bilinear
     - 3.88
     - 6.49
     - 3.89
     - 1.77
     - 3.76
     - 4.27
     - 3.76
   * - mandelbrot 8-bit, 9 from 8, regular, quarter stop
     - 0.55
     - 0.39
     - 0.55
     - 0.47
     - 0.47
     - 0.46
     - 0.47
   * - mandelbrot 10-bit, 9 from 8, sharp
     - 0.35
     - 0.19
     - 0.35
     - 0.28
     - 0.26
     - 0.26
     - 0.26
   * - mandelbrot 10-bit, 9 from 7, smooth
     - 0.42
     - 0.28
     - 0.42
     - 0.29
     - 0.23
     - 0.21
     - 0.23
   * - mandelbrot 10-bit, 9 from 6, bilinear, quarter stop
     - 1.07
     - 0.90
     - 1.12
     - 0.85
     - 0.81
     - 0.80
     - 0.80
   * - Refinement cycles per SB
     - 2,912
     - 2,912
     - 3,168
     - 3,168
     - 3,168
     - 3,168
     - 3,040

The chosen rule brings the testsrc2 sequences searched against a frame two
or three back from 15 to 25% down to 3.6 to 8.4%, and costs 128 cycles more
than the current rule. Sums of minima gain a little on some sequences and
lose on others, at the price of keeping the J of every candidate on 64
partitions until A is known, so the plain 32×32 ranking was kept. The
other variants were not run on three mandelbrot acceptance jobs, which the
table marks as not run.

Three acceptance sequences still miss the 4% target in the model (testsrc2
with frame 3 searched against frame 2 at 8 and 10 bits, and against frame 0),
and so do two of the further testsrc2 sequences. Every mandelbrot sequence
in the table stays below 1% with the chosen rule. For testsrc2 frame 3 from
2 with the current rule, about half of the integer excess (3.9 of 7.6
points) came from 16×16 and 8×8 partitions whose exhaustive best lies more
than 12 samples from both centers, which no choice of centers within the
candidates reaches. These were thought to be the blocks of the noise
checkerboard, whose samples change every frame, and section 11.3 measures
that share. Most of the rest lies 6 to 10 samples from the centers, on the
moving diagonal band of partitions whose quadrant is mostly static
background. Section 11.2 gives a trial rule with centers per 16×16 block
that reaches them.

The refinement stage changes as follows.

* Coarse search outputs Q0 to Q3 besides c0 and c1. Its SAD tree already
  forms the four 8×8 quadrant sums, so the scan takes no more cycles.
* Refinement checks c0, c1, LEFT, ABOVE and ZERO on the SB (320 cycles), then
  Qq on quadrant q with 32-sample row reads (4 × 32 = 128 cycles). It keeps
  the best candidate other than A for each quadrant by 32×32 J.
* The ±4 scan around A covers the whole SB (81 × 16 = 1,296 cycles). The
  scans around the Bq run two quadrants side by side, the left half of the
  integer array reading the region of B0 or B2 and the right half that of
  B1 or B3, so each quadrant row takes 81 positions × 8 cycles and both take
  1,296 cycles. The 64×64 sum is ignored in these passes.
* A region slot holds one 80×80 region at A and four 48×48 regions at B0 to
  B3, 15,616 samples or 19,520 bytes at 10 bits, against 12,800 samples
  before. The copy takes 80 + 4 × 48 = 272 row cycles against 160.
* Fractional search reads a partition of quadrant q from the region of A
  when its integer vector lies within ±4 of A, and from the region of Bq
  otherwise. The 64×64 partition always reads the region of A.

A region slot keeps one bank for each row modulo 4, and each bank is a left
and a right RAM of 44 words of 48 samples. Region A takes words 0 to 19 of
both halves (columns 0 to 47 on the left, 48 to 79 on the right), and B0 and
B2 take words 20 to 43 of the left half while B1 and B3 take the same words
of the right half, so a pair read uses one address in both halves and the two
slots still map to 32 macros of 64 × 256 bits. The copy writes one row a
cycle, 272 cycles in all, because the partition read port returns one row a
cycle, and it reads only the 48 columns of a quadrant region so that no
strip outside the window is read while a spare strip fills.

Integer refinement then takes 448 + 272 + 2,592 = 3,312 cycles per SB. The
copy is not hidden, because it starts only when the checks have chosen the
centers. ``make test-intref`` measures 3,339.1 cycles at full range, and the
pipeline is now bound by integer refinement rather than by fractional
search. ``make accept`` measures 3,262.6 cycles per SB-reference against the
limit of 4,387.

11.1 Interfaces between the stages
----------------------------------

The shared definitions are in ``mme_pkg``.

* Coarse search gives ``out_quads_o`` (``quad_list_t``, Q0 to Q3 in full
  pel) beside ``out_cands_o``, valid with its output token. ``out_cands_o``
  keeps c0, c1, LEFT, ABOVE and ZERO.
* The SB token and the copy request carry ``center_a`` and ``center_b``, a
  ``quad_list_t`` with the center B of each quadrant.
* A region slot holds region A, 80×80 samples whose first sample is at
  (64 sx + Ax − 8, 64 sy + Ay − 8), and the regions B0 to B3, 48×48 samples
  whose first sample is at (64 sx + 32 (q & 1) + Bqx − 8,
  64 sy + 32 (q >> 1) + Bqy − 8), each clamped to the frame as every
  reference read is.
* A region read (``region_rd_req_t``) names the slot, the region
  (``RegionA`` or ``RegionB0`` to ``RegionB3``) and the first of four rows.
  For region A, sample c of a returned row is column c of the region. For a
  region B, samples 0 to 47 are its columns and samples 48 to 79 carry no
  meaning. A pair read (``pair`` set, region ``RegionB0`` or ``RegionB2``)
  returns columns 4 to 43 of that region in samples 0 to 39 and columns 4 to
  43 of the next region in samples 40 to 79, for the ±4 scan of two
  quadrants side by side.
* A partition result's ``region`` bit is 0 when its integer vector lies
  within ±4 of A, which fractional search then reads from region A, and 1
  otherwise, for region Bq of its quadrant. The 64×64 partition always has
  0.

11.2 Centers per 16×16 block
----------------------------

A trial rule adds refinement centers for each 16×16 block. It has been
measured in the reference model only, and neither the interface
specification nor the RTL carries it. The first stage of the coarse SAD
tree sums four averaged samples of a row, so four of its sums give the sum of
the 4×4 averaged samples of a 16×16 block. Coarse search can then keep for
each 16×16 block k of the SB the n best offsets by the block's own sum, with
16 more adders and no extra scan cycles. An offset (dx, dy) gives the block center ``(4 dx, 4 dy)`` in
full pel. Integer refinement scans ±r around every block center, and the
16×16 partition of block k and its four 8×8 partitions take the best vector
of the squares of A, Bq and their own block centers. The 32×32 and 64×64
partitions keep their evaluated sets.

The details below were chosen as the cheapest in hardware.

* An offset is scaled by 4 as for c0 and Qq. At ±2 the squares of
  neighbouring coarse offsets then meet without a gap.
* Block offsets are ordered by the block's sum, ties going to the lower dy
  and then the lower dx, as for Qq. With two centers the second is the next
  offset in this order, even when it neighbours the first.
* A block square is clipped to the range as every square is. The block
  centers always lie within the range, because the coarse offsets do.
* A block square that overlaps the square of A or Bq is scanned in full.
  The order of section 6.5 of the interface specification is total, so a
  vector seen twice never changes a choice and no deduplication is needed.

The model selects a rule with ``mme_model.py quality --rule block16 --radius
r --centers n``, and ``--floor`` adds the excess on uncorrelated partitions
to each line. ``make quality-rules`` grades the model's own search under the
specified rule and four block rules on the eight acceptance jobs of
``perf_single_session``, generated by ``gen_cases.py``, without the
simulator. It keeps the exhaustive search of every job in ``build/quality``
and runs on two processes. A run takes about 6.5 minutes, or about 4.5
minutes when the exhaustive results are already kept.

The table below gives the mean SAD in percent above the exhaustive search for
each rule, as measured by ``make quality-rules``.

.. list-table::
   :header-rows: 1
   :widths: 36 12 13 13 13 13

   * - Job
     - Specified
     - ±2, one center
     - ±3, one center
     - ±1, two centers
     - ±2, two centers
   * - testsrc2 8-bit, 3 from 2, regular
     - 6.04
     - 3.95
     - 3.87
     - 3.52
     - 3.17
   * - testsrc2 10-bit, 3 from 2, sharp
     - 6.35
     - 4.23
     - 4.15
     - 3.84
     - 3.49
   * - testsrc2 10-bit, 3 from 1, smooth, quarter stop
     - 3.71
     - 2.50
     - 2.50
     - 2.21
     - 1.90
   * - testsrc2 10-bit, 3 from 0, bilinear
     - 8.43
     - 3.43
     - 3.40
     - 3.35
     - 3.17
   * - mandelbrot 8-bit, 3 from 2, smooth
     - 0.28
     - 0.18
     - 0.17
     - 0.18
     - 0.17
   * - mandelbrot 8-bit, 3 from 1, bilinear, quarter stop
     - 0.69
     - 0.61
     - 0.61
     - 0.57
     - 0.51
   * - mandelbrot 8-bit, 3 from 0, sharp
     - 0.93
     - 0.53
     - 0.53
     - 0.58
     - 0.53
   * - mandelbrot 10-bit, 3 from 2, bilinear, quarter stop
     - 0.54
     - 0.46
     - 0.45
     - 0.44
     - 0.42

One center per block brings the three testsrc2 jobs that miss from 6.0 to
8.4% down to 3.4 to 4.2%. A radius of 3 gains less than 0.1 point over a
radius of 2, so most of what remains lies on blocks whose best coarse offset
points elsewhere. A second center per block brings every job within 4%, even
at ±1.

11.3 Excess on uncorrelated partitions
--------------------------------------

A partition is counted as uncorrelated when its best integer SAD in the
exhaustive search is at least 0.4 of its median integer SAD over the whole
range, so that its best vector matches little better than a typical vector
does. The threshold lies between the two groups that this ratio forms on the
testsrc2 jobs, where the larger group is the noise area whose samples change
every frame. The excess on these partitions is what no choice of centers aims
at, because their best vector depends on the noise alone. The table below
gives it in points of the job's figure and as a share of the job's excess,
as measured by ``make quality-rules``.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Job
     - Specified, points
     - Specified, share
     - ±1, two centers, points
     - ±1, two centers, share
   * - testsrc2 8-bit, 3 from 2, regular
     - 1.54
     - 25%
     - 0.89
     - 25%
   * - testsrc2 10-bit, 3 from 2, sharp
     - 1.80
     - 28%
     - 1.21
     - 32%
   * - testsrc2 10-bit, 3 from 1, smooth, quarter stop
     - 0.35
     - 10%
     - 0.18
     - 8%
   * - testsrc2 10-bit, 3 from 0, bilinear
     - 2.78
     - 33%
     - 0.94
     - 28%
   * - mandelbrot 8-bit, 3 from 2, smooth
     - 0.00
     - 0%
     - 0.00
     - 0%
   * - mandelbrot 8-bit, 3 from 1, bilinear, quarter stop
     - 0.01
     - 2%
     - 0.01
     - 2%
   * - mandelbrot 8-bit, 3 from 0, sharp
     - 0.25
     - 27%
     - 0.25
     - 42%
   * - mandelbrot 10-bit, 3 from 2, bilinear, quarter stop
     - 0.00
     - 0%
     - 0.00
     - 0%

Under the specified rule the uncorrelated partitions hold 25 to 33% of the
excess of the three testsrc2 jobs that miss, 1.5 to 2.8 points, so no job is
held above 4% by them. By this measure the noise holds a smaller share than
section 11 supposed for the partitions more than 12 samples from every
center. The measure is not a hard floor. The block rules lower it as well,
on the job searched against frame 0 from 2.78 to 0.94 points, because more
positions also find lower minima on noise and because some of these
partitions have a best vector that a center can reach.

11.4 Cycle cost of the block rules
----------------------------------

A block scan runs the four blocks of a block row side by side, reading four
rows of each block's region in one cycle, so one position of four blocks takes
4 cycles and a rule takes 16 n (2r + 1)² cycles. A block region holds the
block at its center with ±r, 7/8 pel and the filter reach of 3 samples left
and 4 right, 24 + 2r samples square (26, 28 and 30 at r = 1, 2 and 3). The
regions are copied from the partition one row a cycle, 16 n (24 + 2r) row
cycles. The block centers are known when the token arrives, so the block copy
can follow the copy of A and Bq while the ±4 scans run, because the scans read
the region slot and the copy reads the partition. The partition is then
released at the end of the block copy, and the block scans follow the ±4
scans. Fractional search still reads each partition's windows from one
region, so its 3,072 cycles (2,048 with quarter stop) do not change.

The estimates below add the block scan, and in the last column also the
copy, to the measured 3,339.1 cycles of integer refinement
(``make test-intref``) and 3,262.6 cycles per SB-reference
(``make accept``), because integer refinement bounds the pipeline. The limit
is 4,387 cycles per SB-reference. The figures are estimates from these
counts, and none has been simulated.

.. list-table::
   :header-rows: 1
   :widths: 20 11 14 15 13 14 13

   * - Rule
     - Block scan
     - Block copy, row cycles
     - Region slot, samples added
     - Integer refinement
     - Per SB-reference, copy overlapped
     - Per SB-reference, copy in series
   * - Specified
     - 0
     - 0
     - 0
     - 3,339.1 (measured)
     - 3,262.6 (measured)
     - 3,262.6 (measured)
   * - ±2, one center
     - 400
     - 448
     - 12,544
     - 3,739
     - 3,663
     - 4,111
   * - ±3, one center
     - 784
     - 480
     - 14,400
     - 4,123
     - 4,047
     - 4,527
   * - ±1, two centers
     - 288
     - 832
     - 21,632
     - 3,627
     - 3,551
     - 4,383
   * - ±2, two centers
     - 800
     - 896
     - 25,088
     - 4,139
     - 4,063
     - 4,959

Two rules bring all eight jobs within 4% at an estimated average within
4,387 cycles. Two centers at ±1 reach 3.84% at worst for about 3,551 cycles,
and two centers at ±2 reach 3.49% for about 4,063. The rule with two centers
at ±1 is preferred, because it adds the fewest scan cycles. Its cost is a
region slot of 37,248 samples instead of 15,616 (74,496 for the two slots),
and a partition held for 1,552 cycles of each SB instead of 720 before its
strips are freed for fills.

The overlap of the block copy with the ±4 scans is a requirement of the rule,
not an option. In series the rule costs 4,382.6 cycles on the measured
period, and 4,459.1 if integer refinement sets the period, which misses the
limit. The review of this plan (``doc/design_review.rst`` section 2)
also found that the later partition release delays a full window refill past
the period, and that the block copy needs region RAMs of its own, because the
scans read four rows of the A and Bq regions in every cycle. Both must be
settled before the rule goes into the specification.

Adopting that rule would change the units as follows.

* Coarse search adds the block sums beside its SAD tree, keeps the two
  lowest sums of every 16×16 block and their offsets while it scans, with
  one compare-and-insert stage per block, and passes the 32 block centers
  with its output token. The scan keeps its 561 cycles.
* Integer refinement sends the block centers with the copy request, and
  after the ±4 scans runs 2 centers × 4 block rows × 9 positions of 4 cycles.
  The 16×16 and 8×8 sums of these passes enter the same running best as the
  quadrant passes. A partition result's region field names region A, region
  Bq or one of the two block regions of its block.
* The reference cache copies the 32 block regions of 26×26 samples after
  regions A and B0 to B3 and signals the two copies done apart. It releases
  the partition after the block regions. A block read returns four rows of
  the four block regions of a block row, 104 samples a row.
* Fractional search reads the windows of a partition from the region its
  result names. Its cycle count does not change.
