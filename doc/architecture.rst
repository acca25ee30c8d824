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
datapath widths, except those given with the make target that measured
them.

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
     - 561 offsets in 622 cycles (section 11.5.1)
     - Averaged source SB, averaged reference window
   * - Integer refinement
     - n
     - 5 candidates × 64 rows and 4 quadrant candidates × 32 rows = 448
       cycles, the region copy of 272 rows, then ±4 scans of
       2 × 81 × 16 = 2,592 cycles and block scans of 288 cycles
       (section 11.5)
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

The pipeline is bound by integer refinement at about 3,627 cycles per SB,
with the region copy of section 11 between its checks and its scans, and
fractional search behind at about 3,100. The target average is 4,387 cycles
per SB-reference with 100 to 400 cycles of read latency, so about 760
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
grant. A quantum ends early when its job is killed, its session is reset or
its job runs out of SBs. Every halt but a descriptor fetch fault kills each
job that still has SBs to grant, so a halted session holds the engine only
for the jobs admitted before a fetch fault (section 8.6).

Bandwidth buckets are updated every cycle for all sessions. The charge at
grant is 968 beats per SB (988 for a RECT job, section 12.3) and 2,016 more when the session holds no partition,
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
session still holds its client until the first is issued. A parked request
keeps ``sess_busy[s]`` set, because the session's count can fall to 0 while
the request waits. Every response is counted, whether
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

.. code-block:: text

   kill_t = { session, seq_first, seq_last, code }

8.1 Kills and job-end codes
---------------------------

Every stage that holds a token of that session with a sequence number in
``[seq_first, seq_last]`` (compared with ``mme_pkg::seq_in_range``) sets its
kill flag, and a job-end token takes the status that
``mme_pkg::killed_status`` gives. The descriptor engine gives the same codes
to the job slots it serves through the flush path (section 8.3).

Codes follow job order, not the order in which kills are made. A job takes
the code of the kill with the oldest first job that reaches it, and of two
kills with the same first job, the earlier. A kill with code FLUSHED comes
from a completion fault, whose job is older than every job it covers. A job
holds a code other than FLUSHED only as the first job of its kill, or as an
invalid descriptor, so the token's status and the kill are enough to apply
the rule, as the following table gives.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Status before
     - Kill that reaches the job-end
     - Status after
   * - OK
     - The job is ``seq_first``
     - ``code``
   * - OK
     - A later job
     - FLUSHED, or SESSION_RESET for a session reset
   * - SESSION_RESET
     - Any
     - Unchanged
   * - Any other
     - ``code`` is SESSION_RESET
     - Unchanged
   * - Any other
     - The job is ``seq_first`` and ``code`` is not FLUSHED
     - Unchanged
   * - Any other
     - A later job, or ``code`` is FLUSHED
     - FLUSHED

A kill never reaches a job whose completion has been issued, because every
kill starts at a job without an issued completion and completions leave in
job order. The later fault therefore re-codes the job while its job-end is
still in the pipeline, in a slot or held by the result writer (section 8.4).
The source unit and coarse search apply the function to every job-end they
hold, not only to those still OK. A stage applies a kill to the tokens it
holds, and a token that it hands on in the kill's cycle leaves without it,
so every stage also applies the kill of the cycle to the token it takes in.
Applying one kill twice gives the same status, so the issue stage may apply
the kill of a cycle to a job-end whose slot code already includes it.

For a session reset the code is SESSION_RESET, and the result writer writes
no completion for a job-end token with that status or for any job-end token
of a session whose state is RESETTING. Every token of a reset job reaches
the result writer before the session leaves RESETTING, so this suppresses
exactly the completions of the killed jobs. A reset kill re-codes nothing,
and no other kill reaches a reset job, because faults and commands other than
RESET are ignored during RESETTING.

The job-ends of admitted jobs that have no token in the pipeline yet leave
through the flush path, which the issue stage serves before grants and in
round robin over the sessions. An SB token that waits at the issue stage's
output when its job is killed ends the quantum at once, uncounted, and is
handed on afterwards. A killed SB token is passed on without computing, and
the stage releases its slot, region slot or partition once the outstanding
reads that target it have returned.

Killed tokens keep their place in the token order. A killed SB token holds
its source slot until fractional search frees it, which happens in token
order behind the searched SBs ahead, and its partition until it reaches
integer refinement. The pipeline behind a kill therefore moves up only
as fast as the searched SBs ahead of the killed ones leave it (section
11.5.2).

8.2 Fault register and commands
-------------------------------

The engine takes a fault into a register of its own (``fault_valid_q``,
``fault_q``) and acts on it in the next cycle, so the lookup of the faulting
session's slots starts at a flop. A command is likewise registered
(``cmd_valid_q``, ``cmd_q``) and takes effect in the cycle after it arrives.
It then takes that cycle's kill, and a fault in the register waits. A
completion write fault needs no slot lookup and is taken straight from the
port when the register is empty and no command is pending or, for its own
session, arriving. The write response that raises it also lets the result
writer issue the next job's completion three cycles later.

A fault of a session meets a command of the same session when it is in the
fault register in the command's arrival cycle or is taken into it in that
cycle. The fault then waits for the arrival cycle, and the order of the two
is settled at flops (``meet_q``, ``first_q``) from the fault's sequence
number and the session's completed and admitted jobs. The order is given in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Order against a fault that meets it
   * - ABORT
     - The ABORT goes first when the fault's job is admitted and younger than
       the oldest job without an issued completion, which is the ABORT's
       first job (rule R8). The fault then finds its job killed. Otherwise the
       fault goes first and the ABORT is held one cycle, so a fault of the
       ABORT's first job or of a job whose completion has been issued halts
       the session with its own code, and the ABORT is then ignored.
   * - RESUME
     - The fault goes first and the RESUME is held one cycle (rule R18).
   * - RESET
     - The RESET goes first and the fault is ignored (rule R10).

The first job of a held ABORT is worked out for zero, one and two
completions of the session by the cycle it takes effect, and the completion
notice of that cycle picks one, as for a kill.

The AXI port can hold two more faults of the session, one in its output
register and one in the session's pending slot, and these are not yet in the
engine when the command arrives. A command that would act, an ABORT of a
RUNNING session or a RESUME of a HALTED one, waits instead of taking effect
when in its cycle the port reports a fault of its session
(``fault_pending_i[s]``), or the fault register holds one that did not meet
the command. An ABORT of a session in any other state, a RESUME of a session
that is not HALTED and a command put back from waiting take effect at once,
and a RESET never waits. Each session has a queue of waiting commands,
``park_count_q[s]`` of them, the first of kind ``park_resume_q[s]`` and the
later ones alternating. While commands wait, the faults of the session are
taken one by one as they reach the fault register.

* Beside a waiting RESUME every fault is taken as usual, which is section 9.2
  for a HALTED session.
* Beside a waiting ABORT of the RUNNING session a fault is taken as usual
  unless its job is admitted and younger than the oldest job without an
  issued completion in that cycle (worked out for both completion choices).
  Such a fault is dropped, because the ABORT, or an older fault taken before
  it, kills its job.
* When a fault that makes no kill is taken beside a waiting ABORT, a dropped
  one included, and the port reports no further fault of the session in that
  cycle, the ABORT takes effect in the same cycle with that cycle's kill. Its
  kill then reaches the result writer in the cycle after, when the writer's
  hold of the session's job-ends can end at the earliest (section 8.4), so
  the ABORT's first job is the one it had when it began to wait.

An ABORT that heads the queue is removed without effect once the session
leaves RUNNING, because a fault that went first halted it. A command
otherwise leaves the queue when it is put back into the command register
(``cmd_inj_q`` set), which happens once neither the port nor the fault
register holds a fault of the session, in a cycle in which the register is
free and no command arrives, the lowest such session first and one command
of a session at a time. A put-back command takes effect as an arriving one
would but never waits again, so faults raised after that point are taken
after it. The put-back serves a waiting RESUME, the commands behind the first
one, and an ABORT whose last fault the port drops without passing it on.

A command of a session whose queue is not empty joins the queue behind the
waiting ones when it would otherwise take effect, so commands take effect in
the order of their writes. Two commands of the same kind in a row act as one,
because the second finds the session in the state the first left. An ABORT,
a RESUME and an ABORT in a row act as one ABORT, because no job is admitted
between them and the second ABORT finds every job the first one killed. The
queue therefore never holds more than RESUME, ABORT, RESUME, and a RESET
empties it. A command in the register is held for at most one cycle (a fault
that met it), and the registers give commands at least four cycles apart,
so a command in the register is never overrun.

A descriptor fetch in flight of the session is discarded when a command of
the session is in the command register, which includes the cycle in which a
command begins to wait, so the fetch can neither be admitted nor halt the
session while the command waits. A waiting ABORT keeps the session from
fetching and from leaving RUNNING for IDLE, so an ABORT given with nothing
left to do still halts the session (section 9.3). The first job of the ABORT
is the oldest job without an issued completion when it takes effect. The
result writer holds every job-end that a kill could still re-code while the
port holds a fault of the session (section 8.4), so while the ABORT waits,
only a completion that was already past that hold when the ABORT arrived, or
a FLUSHED one, can be issued. That is the race of rule R7. A put-back ABORT
takes effect a few cycles after the hold ends, which widens that race to
those cycles. It happens behind a waiting RESUME or when the port drops the
ABORT's last fault, and the port drops a fault only when its job has been
killed or, for a read, has its completion issued.

8.3 Job slots
-------------

The engine has a slot for each of a session's four admitted jobs, indexed by
the sequence number modulo 4, with the job's parameters, a killed bit and
the code its job-end takes. A kill sets the bit of every slot it covers and
re-codes the slot by the table of section 8.1, from the slot's own code when
the bit was already set. Only the admission of the next job into the slot
clears the bit. The bit therefore outlives RESUME, later kills and the job's
completion. Each kill is worked out both without and with a completion of
the session's oldest job in the same cycle (section 8.4), for the slot codes
as for the kill itself. A slot holds one of the four jobs before the next
sequence number, so a fault is matched to a slot only when its sequence
number is within that distance. The engine then takes a fault as follows.

* A fault of a job whose slot is killed is dropped, except a completion
  fault.
* A read or write fault of a job beside a waiting ABORT is dropped when the
  job is younger than the ABORT's first job (section 8.2).
* A read or write fault of a job without an issued completion kills that job
  and the later ones, with the fault's code for the job. This holds in
  every state but IDLE and RESETTING, and the session halts only from
  RUNNING.
* A completion fault, or a write fault that reaches the engine after its
  job's completion while the slot holds the job unkilled, halts the session
  and flushes the jobs without an issued completion.
* Any other fault is dropped, which covers read faults of completed jobs and
  the fetch of the next descriptor.

A write fault can reach the engine after its job's completion, because the
port's pending slots drain in turn over the sessions. Descriptor fetch waits
while the port or the engine's fault register holds a fault of the session,
so the job's slot is not admitted again before that fault has been taken. A
session reset also ends only when neither holds a fault of the session.

A fault of the session taken from the fault register or straight from the port
discards the session's descriptor fetch in flight (``fetch_discard``), except
the fetch's own read fault, which carries the next sequence number and halts
the session through the read response. The discarded fetch still issues its
read and takes both beats, then ends without admission and without a fault.
The admission comes two cycles after the last beat and is refused in a cycle
in which a command or a fault of the session is taken, and in any state but
RUNNING. A fetch is therefore admitted only before the cycle in which a fault
is taken, and the kill of that fault then covers its job. HEAD does not move
from the halt to RESUME, and RESUME fetches again from HEAD. A fetch does not
start while the session's last admitted descriptor is invalid
(``sess_q[s].bad``), so none is in flight when that descriptor's job-end halts
the session. A fetch is also discarded when TAIL no longer covers its index
(section 8.6).

8.4 Completions and the result writer's hold
--------------------------------------------

A completion issued by the result writer in the cycle of a command or a
fault counts as issued, as it does at the AXI port. The result writer holds
back a completion that the kill of the same cycle covers, so the completion
notice arrives late in the cycle. The engine therefore works out each kill
both without and with a completion of the session's oldest job and picks one
with the notice just before its registers.

The result writer holds a job-end whose status is not FLUSHED while the AXI
port reports a fault of its session as pending (``fault_pending``), and for
as long after as the engine's register may still hold that fault, which is
while ``fault_ready`` stays low. This covers job-ends that no kill has
reached, invalid descriptors, and job-ends that a kill gave its own code
(a fault code or ABORTED), which a fault of an older job can still re-code
to FLUSHED (section 8.1). The kill then reaches the job-end before its
completion is issued, however long the port's drain, a command or another
fault in the register delays it. The hold ends once the fault has left the
register, whether or not it made a kill, so no job-end waits for a kill that
never comes. A FLUSHED job-end is never re-coded and is not held. Other
sessions' job-ends are not held, but a job-end held in the token stage
delays the tokens behind it, as a job-end waiting for its session's write
responses does.

The case that needs the hold for a killed job-end is a completion write
fault of job k that reaches the engine after a fault of job k + 1 gave job
k + 1 its own code. The write response that raises the fault also ends the
result writer's wait for job k's completion write, and the port raises the
fault as pending in the cycle after the response, before the result writer
can issue job k + 1's completion.

The result writer writes one record per searched SB and counts the write
responses of each job. The source unit passes an SB token on only when the SB
is complete in its slot and its averaged writeback has its write response, so
the result writer sees every averaged write of a job completed before the
job-end token. When the job-end token arrives, every write of the job has
its response and no fault of the session is on its way to the engine, it
writes the completion, and after that write's response it
signals the registers, which advance CPL_COUNT and set IRQ_PENDING. It
signals the descriptor engine as well.

8.4.1 Length of the hold
~~~~~~~~~~~~~~~~~~~~~~~~

The hold of the job-end of job k of session s lasts while a fault of s is in
the AXI port's pending slot or output register or in the engine's fault
register, and one cycle after. The bound on its length H derived here holds
for a hold during which no ABORT or RESUME of s waits, none is written
during the hold or in the two cycles before it, and no DOORBELL write of s
moves TAIL back to HEAD during it. S is the number of sessions (32),
c the number of CMD writes during the hold and the two cycles before it, a
RESET of s included, and p the number of commands waiting when it starts (at
most 3 for each session).

#. A fault holds the job-end for at most S + 2 cycles when the fault
   register is never stopped. Its slot is drained after at most S − 1 other
   slots, one a cycle, and the fault then takes one cycle in the output
   register and one in the fault register, where it is acted on. The hold
   bit of the result writer clears in the cycle after.
#. Only jobs k to k + 3 of s can be admitted or fetched while job-end k
   waits, because a fetch starts only with fewer than four jobs after the
   last issued completion (job k − 1). The port drops every read fault of
   job k − 1 or earlier on arrival, and the only write of those jobs that
   can still fail is the completion write of job k − 1.
#. A fault of a job that no kill has reached kills that job and every later
   one when the engine takes it. The port then drops every fault of these
   jobs on arrival and empties its slot of them. A fault of the descriptor
   fetch makes no kill. The fetch's read response halts the session unless
   the fetch was discarded. A fetch is discarded when s leaves RUNNING, when
   a command of s is in the command register, when the engine takes a
   fault of s, which halts a RUNNING session here because the fetch started
   while no fault of s was pending, or when TAIL of s moves back to the
   fetch's index. A RESUME of a RUNNING session changes nothing but discards
   the fetch, so the job could be fetched again and fault a second time.
   That is why a RESUME written in the two cycles before the hold, which is
   still in the command register during it, is excluded too, and so is a
   DOORBELL write of s that moves TAIL back to HEAD during the hold. No other
   fetch of s starts, so each of jobs k to k + 3
   gives at most one fault that holds the job-end for its full length, and
   those that make a kill are taken in order of decreasing job.
#. The completion fault of job k − 1 flushes job k, and a FLUSHED job-end is
   not held, so it is the last fault of the hold. Together with item 3, at
   most five faults hold the job-end for their full length.
#. A fault of a job that a kill has just reached can still be pending for at
   most three cycles after the kill, when it was written into the slot or
   the output register before the killed bit reached the port.
#. A command stops the fault register for at most three cycles (its
   arrival for a fault of the same session, its cycle in the command
   register, and a second one when it met a fault that went first), and a
   waiting command that is put back stops it for one. A command that waits
   is put back once, so c writes and p waiting commands stop it for at most
   4c + p cycles.

The hold is therefore bounded as follows.

.. code-block:: text

   H ≤ 5 × (S + 2) + 5 × 3 + 4c + p = 185 + 4c + p cycles

A job-end of another session that waits in the token stage behind a held
job-end waits at most H longer than it would without the hold. The rest of
the held job-end's stay (three cycles, the write responses of its session
and the completion base read) is bounded by no limit of the specification,
because the specification gives no write response latency.

The bound does not hold beside a waiting ABORT of s. A fault of a job
younger than the ABORT's first job is then dropped without a kill (section
8.2), so every failing burst of jobs k + 1 to k + 3 can start a new
residence, and the hold lasts until S + 5 cycles after the last of them.
How long the tokens of s before the result writer keep issuing failing
bursts is not derived. Window-failed bursts are answered by the port itself,
so the read latency limit does not bound them. A RESUME of s can add one
fetch fault of at most S + 5 cycles each time it is given, and one given
while s is RUNNING can let a job fault twice (item 3). Neither is counted
in the bound. ``a_cross_hold_bound`` checks the bound in
every top-level run (``verification.rst`` section 1.3).

The live start bound of ``interface.rst`` section 8.6 is budgeted below. A
held job-end stops the token chain for the length of its hold, and it is
assumed here that the stages behind it lose no more than that length.

.. list-table::
   :header-rows: 1
   :widths: 46 22 32

   * - Term
     - Cycles
     - Basis
   * - Live start without a fault, worst case measured
     - 37,208
     - ``make fairness``
   * - Each held job-end that leaves the result writer between the
       DOORBELL write and the live start, no command
     - at most 185
     - this section
   * - Limit
     - 40,000
     - specification
   * - Margin for held job-ends
     - 2,792, or 15 holds of 185 cycles
     - difference of the rows above

The load of use case 2 has no faults, so no job-end is held under it. With
faulting sessions beside the live one, the number of held job-ends ahead of
a live start is not bounded here, and neither are flush-path job-ends of
other sessions served before the live grant.

8.5 End of a session's work
---------------------------

A RUNNING session goes to IDLE when HEAD equals TAIL, CPL_COUNT equals HEAD,
every admitted job has its completion issued, no descriptor fetch is in
flight, and neither the AXI port (``fault_pending_i[s]``) nor the engine's
fault register holds a fault of the session and no ABORT of it waits. A
completion write fault of the last job therefore finds the session RUNNING,
however late the port drains it, halts it with WRITE_ERROR or WINDOW_FAULT
and sets IRQ_PENDING.ERROR. The port reports the fault as pending one cycle
after the write response reaches it, and CPL_COUNT advances one cycle later
still, so the engine never sees the last completion counted without the
fault. A
fault that the engine then drops, such as a read fault of a killed job that
the port still held, only delays the change to IDLE.

8.6 Grants and descriptor fetches
---------------------------------

The engine offers the SBs of a session to the scheduler through
``sess_avail``, which is registered from ``runnable``. A session is
runnable while its STATE is RUNNING or HALTED and its current job has SBs
not yet issued, is not killed and is not an invalid descriptor. The
scheduler takes a session with ``sess_avail`` at 0 as not eligible and drops
its deficit (section 6), so the engine's rule is the eligibility rule of
``interface.rst`` section 8.1.

Every halt but one kills each job that still has SBs to grant. A read,
write or window fault of job k kills k and the later jobs, and the earlier
jobs have issued every SB, because SBs are issued in job order. An ABORT
and a completion fault kill every job without an issued completion. An
invalid descriptor halts the session at its own job-end, which is issued
after the last SB of every earlier job. A descriptor fetch fault halts the
session from its read response, and the jobs admitted before it can still
have SBs left, which is the usual case when the next descriptor is fetched
ahead. These jobs stay runnable while the session is HALTED, are granted,
run to their end and complete with their own codes, so CPL_COUNT reaches
HEAD without RESUME. Nothing is fetched from the halt to RESUME, because a
fetch needs STATE RUNNING.

The issue stage (``iss_stop``) ends a granted quantum early only when its
job is killed or its session is neither RUNNING nor HALTED. The quantum that
runs when a fetch fault is taken therefore keeps its grant, and its SBs are
charged to the deficit, the cap bucket and the bandwidth bucket once, as
without the halt. The following table gives the outcome of each later event
for the jobs admitted before a fetch fault.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Event while they have SBs left
     - Outcome
   * - RESUME
     - STATE becomes RUNNING and fetching continues at HEAD. The jobs keep
       their SBs and their place.
   * - ABORT
     - Ignored, because STATE is HALTED (``interface.rst`` section 4.3).
       The jobs run on.
   * - RESET
     - Every job is killed with SESSION_RESET and the session is RESETTING,
       so it is no longer runnable.
   * - ENABLE at 0 or QUIESCE at 1
     - No grant, as for a RUNNING session. The jobs continue when the
       scheduler runs again.
   * - Read, write or window fault of one of the jobs
     - That job and the later ones are killed with the codes of section 8.1.
       STATE and ERROR keep the fetch fault's values (R9).
   * - Completion fault of an earlier job
     - Every job without an issued completion is flushed. STATE and ERROR
       keep their values.

The fetch of a session starts only while the session is RUNNING, no fault of
it is pending, no command of it waits, QUIESCE is 0, the last admitted
descriptor is valid, at most one admitted job has its job-end still to
issue, fewer than four admitted jobs are without an issued completion, and
TAIL is ahead of HEAD. The ring check of the registers and the discard
below keep ``(HEAD − CPL_COUNT) mod 2^16 ≤ (TAIL − CPL_COUNT) mod 2^16 ≤
E``, and under that bound TAIL is ahead of HEAD exactly when the two differ,
so the engine compares them for inequality (``need_fetch``).
``a_tail_not_behind`` checks the lower half of the bound at the engine's
inputs in simulation.

A DOORBELL write of T = HEAD passes the ring check, also while the
descriptor at HEAD is being fetched. The fetch is then no longer covered by
TAIL and is discarded. It still issues its read and takes both beats, and it
ends with neither an admission nor a fault, so HEAD does not count it. The
fetch sets its discard flag (``discard_q``) in any cycle in which TAIL of its
session equals its index, or in which the registers hold a DOORBELL write of
the session with that value in ApbSelect or ApbEval (``doorbell_valid``).
The write lands at the end of ApbEval, and ApbSelect of a DOORBELL lasts one
cycle because it is no context word, so every write that lands by the end
of the admission cycle is seen in the cycle before it. The admission reads
only the flag, as before. A write whose ApbEval comes after the admission
cycle is checked against the advanced HEAD and refused. A DOORBELL of T =
HEAD to a RUNNING session with full strobes always passes the ring check,
so the registers' decode of the write is exact. TAIL then equals HEAD, the
session goes to IDLE once its jobs are complete, and a later DOORBELL
fetches the descriptor again and admits it once.

The compare takes the session of the fetch from ``pick_q``, which holds it
while the fetch is busy, and HEAD from the multiplexer that starts the
fetch. The fetch's own session register leads the engine's path with the
least slack, to the command queue count, and gains no load. The engine's
proof follows each fetch with its own session and index registers and shows
that a fetch that has seen TAIL at its index, or such a DOORBELL in flight,
is neither admitted nor faulted. The register file adds the outputs below,
decoded from its APB registers.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Meaning
   * - ``doorbell_valid_o``
     - A DOORBELL write with full strobes is in ApbSelect or ApbEval
   * - ``doorbell_session_o``
     - Its session
   * - ``doorbell_tail_o``
     - Its value

8.7 Cost
--------

The fault order adds the flops below to the descriptor engine. The job-order
rule of section 8.1 and the result writer's hold add none, only the compare
of the status in ``killed_status`` at every stage that holds a job-end.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Register
     - Flops
     - Use
   * - ``park_count_q``
     - 64
     - ABORT and RESUME commands waiting for the port's faults of the
       session, zero to three
   * - ``park_resume_q``
     - 32
     - Kind of the first waiting command
   * - ``cmd_inj_q``
     - 1
     - Command in the register was put back from waiting

None of it adds a path from a port to a kill that the engine did not have.
The wait decision and the release of a waiting ABORT read
``fault_pending_i`` of one session, the OR of a flop and a session compare in
the port followed by a 32-to-1 select, which is shorter than the path of a
completion fault taken straight from the port.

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
SESSION_RESET, holds the session in RESETTING, and ends the reset when no
token of the session is in flight and ``sess_busy[s]`` is clear. The end is
registered (``reset_done_q``) and sent to the registers as a one-cycle
pulse. In the cycle of the pulse the session still reads RESETTING, and at
its closing edge the engine sets STATE to IDLE and clears HEAD and ERROR
while the registers clear TAIL, CPL_COUNT and IRQ_PENDING. STATE, the
counters and the ring check of a DOORBELL write therefore change at one
edge. A DOORBELL write whose ring check falls in the pulse cycle is refused
because STATE is RESETTING, and one in the cycle after is checked against
HEAD and CPL_COUNT at 0 and lands with no clear behind it. The end
condition is not evaluated while the pulse is out, so the pulse is never
repeated. Nothing can change the session in the pulse cycle, because
RESETTING takes no fault, no command but RESET (which it ignores) and no
admission, and the session has no token, no fetch and no transfer.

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
The 16×16 and 8×8 partitions of each 16×16 block also see ±1 around the two
best coarse offsets of that block (section 11.5).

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
centers. ``make test-intref`` measured 3,339.1 cycles at full range with
the quadrant centers, and the pipeline is bound by integer refinement rather
than by fractional search. With the block centers of section 11.5 it
measures 3,626.0 cycles, and ``make accept`` measures 3,522.3 cycles per
SB-reference against the limit of 4,387.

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
specified rule, the quadrant rule that it replaced and four block rules on
the eight acceptance jobs of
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
     - Quadrant rule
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
     - Quadrant rule, points
     - Quadrant rule, share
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

Under the quadrant rule the uncorrelated partitions hold 25 to 33% of the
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
   * - Quadrant rule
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
settled before the rule goes into the specification, and section 11.5
settles them.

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
  the four block regions of a block row (section 11.5.2 gives its form).
* Fractional search reads the windows of a partition from the region its
  result names. Its cycle count does not change.

11.5 Block rule design
----------------------

This section designs the rule of section 11.2 with two centers per 16×16
block at ±1 for the RTL of coarse search, the reference cache, integer
refinement and fractional search. The rule is the specified search
(sections 6.3 and 6.6 of the interface specification) and is built in the
RTL of the four units. The cycle figures below are the estimates that the
design was made from, and section 11.5.9 gives the measured figures and the
points where the RTL departs from this design.

Integer refinement handles an SB in the order given below. The block
centers arrive from coarse search with the token. One copy request covers
regions A and B0 to B3 and then the block regions, so the block copy runs
while the ±4 scans read regions A and Bq, and the block scans follow the ±4
scans. The cycles are counted from the token's arrival at full range with
the window already filled.

.. list-table::
   :header-rows: 1
   :widths: 26 20 20 14 20

   * - Step
     - Partition read path
     - Region slot
     - Cycles
     - Starts at about
   * - Window check
     - none
     - none
     - 3
     - 0
   * - Candidate checks
     - 448 row reads
     - none
     - 448
     - 3
   * - Ranking of A and Bq
     - none
     - none
     - about 12
     - 451
   * - Copy of A and B0 to B3
     - 272 row reads
     - A and B banks written
     - 275
     - 465
   * - Block copy
     - 832 row reads
     - block banks written
     - 835
     - 740
   * - ±4 scans
     - none
     - A and B banks read
     - 2,592
     - 740
   * - Partition release
     - none
     - none
     - none
     - 1,575
   * - Block scans
     - none
     - block banks read
     - 288
     - 3,332
   * - Drain and handoff
     - none
     - none
     - about 10
     - 3,620

The start cycles add the counted read cycles to the handshake and pipeline
latencies of the current RTL. The whole adds up to the measured 3,339.1
cycles of ``make test-intref`` plus the 288 cycles of the block scans.

11.5.1 Coarse search
~~~~~~~~~~~~~~~~~~~~

The SAD array of the scan is made of 16 instances of ``mme_coarse_row``, one
for each row of the averaged SB. In the first stage of the SAD tree a row
registers its 16 window samples from the band being scored. It holds its
averaged source row and the mask of its samples inside the averaged frame,
both loaded during the source fetch. In the second stage it registers the
sum of every group of four absolute differences (``sum_q``, 12 bits), which
the scan reads as ``lane_sums``. Block k of the SB has block row
by = k >> 2 and block column bx = k & 3, and its sum is the sum of
``lane_sums[4 by + r][bx]`` over r = 0 to 3. Sixteen four-input adders form
the 16 block sums (14 bits) in stage 3 beside the pair sums, and the ranking
registers of each block take them in stage 4 beside the quadrant sums, with
the offset that ``tree_dx_q[2]`` and ``tree_dy_q[2]`` carry. A block sum
covers only averaged positions inside the averaged frame, because the rows
mask their differences.

Each block keeps a first and a second entry, each a sum and an offset held
as ``int_mv_t`` in full pel (4 dx, 4 dy), as for the quadrant candidates.
Every cycle with a valid tree output, each block inserts its new sum as
follows.

* When the first entry is empty or the new sum is below its sum, the first
  entry moves to the second and the new offset becomes the first.
* Otherwise, when the second entry is empty or the new sum is below its sum,
  the new offset becomes the second.

The scan visits the offsets in raster order, dy outer and dx inner, and both
compares are strict, so on equal sums the entry already held stays ahead.
That is the tie rule of the specification text in section 11.5.6 (lower dy,
then lower dx). With a single offset (CX = CY = 0) the second entry stays
empty and the output gives K1 = K0.

The stages below carry the block ranking. The added logic of each stage has
the depth of logic that the same stage already holds, so the ranking adds no
stage.

.. list-table::
   :header-rows: 1
   :widths: 10 22 30 38

   * - Stage
     - Present registers
     - Added registers
     - Added logic in the stage
   * - 1
     - ``window_q``, ``source_q`` and ``source_valid_q`` of every row
     - none
     - none
   * - 2
     - ``sum_q`` of every row
     - none
     - none
   * - 3
     - ``pair_q``
     - 16 block sums of 14 bits
     - one four-input add of 12-bit terms per block, as for ``pair_q``
   * - 4
     - ``qsad_q``
     - first and second entries of 16 blocks
     - two 14-bit compares and a 2:1 select of 30 bits per block, as the
       two-best logic does on 18-bit sums
   * - Output
     - ``best0_q``, ``best1_q``, ``quads_q``
     - ``blocks_q``
     - capture at scan done

The ranking ends within the tree flush that the scan already waits for, so
it adds no scan cycle. The flops added are counted below.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Registers
     - Count
     - Flops
   * - Block sums
     - 16 × 14
     - 224
   * - Ranking entries (two sums of 14 bits, two offsets of 16 bits and two
       valid bits per block)
     - 16 × 62
     - 992
   * - Output list
     - 32 × 16
     - 512
   * - Total
     -
     - 1,728

Coarse search gives ``out_blocks_o`` beside ``out_cands_o`` and
``out_quads_o``, valid with its output token. The list does not ride on
``sb_token_t``, because every token register of the pipeline would then
carry 512 more bits. ``mme_pkg`` adds the constants ``NumBlocks`` (16),
``BlockCenters`` (2), ``BlockRadius`` (1), ``BlockMargin`` (5) and
``BlockRegionSize`` (26), the type ``block_list_t`` (``int_mv_t`` of 16
blocks) and the struct given below.

.. list-table:: ``block_centers_t``
   :header-rows: 1
   :widths: 16 26 10 48

   * - Field
     - Type
     - Bits
     - Content
   * - ``first``
     - ``block_list_t``
     - 256
     - K0 of blocks 0 to 15, element k for block k = 4 by + bx, each x then
       y as signed 8-bit full pel
   * - ``second``
     - ``block_list_t``
     - 256
     - K1 of blocks 0 to 15, equal to K0 when only one offset exists

Synthesis keeps the 16 rows as modules, so that one row can be built and
laid out alone (``make synth UNIT=coarse MODULE=coarse_row``). Every input
of a row goes straight into one of its own flops, and its sums leave from
flops, because synthesis can neither buffer nor merge logic of the scan
across the row boundary. The scan drives each row with the table below.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Row input
     - Driven by
     - Row register
   * - ``window_i``
     - columns 0 to 15 of the band row, selected by ``compute_band_q``
     - ``window_q``, every cycle
   * - ``source_load_i``
     - ``source_load_q``, one flop per row, decoded a cycle before the
       averaged read data returns
     - load enable of ``source_q`` and ``source_valid_q``
   * - ``source_i``
     - ``avg_rd_data_i``, shared by all rows
     - ``source_q``
   * - ``source_valid_i``
     - the row and column compares of the SB against the averaged frame
     - ``source_valid_q``

The input stage adds one cycle to every scan. A scan takes
46 + 2 CX + 2 CY max(20, 2 CX + 2) cycles from start to done, 622 at full
range for 561 offsets. The output token of a searched SB is therefore
offered one cycle later after its scan starts, and the token slot that it
frees and the window fetch of a later SB can follow one cycle later too.
The averaged source reads keep their cycles relative to the scan start. The
following table gives the synthesis figures at the slow corner before
placement.

.. list-table::
   :header-rows: 1
   :widths: 22 18 14 12 34

   * - Build
     - Worst setup slack
     - Cells
     - Flops
     - Make target
   * - ``mme_coarse``
     - +434.0 ps
     - 195,338
     - 26,935
     - ``make synth UNIT=coarse``
   * - ``mme_coarse_row``
     - +758.7 ps
     - 4,129
     - 384
     - ``make synth UNIT=coarse MODULE=coarse_row``

11.5.2 Reference cache
~~~~~~~~~~~~~~~~~~~~~~

The block regions of a slot are held in RAMs of their own, apart from the
banks of A and B0 to B3, because the ±4 scans read the A and B banks in
every cycle of the block copy. A slot has four block banks, one for each
region row modulo 4. A bank word holds one row of the four block regions of a
block row side by side, block column bx in bits 260 bx to 260 bx + 259 and
sample c of that row at bit 260 bx + 10 c. The word address is
``{second, block row, row >> 2}``, so group g of bank b holds region row
4 g + b, as in the A and B banks. One read of the four banks returns four
consecutive rows of the four regions that a block scan takes, and the same
read serves fractional search for one region. The storage is given below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Item
     - Value
   * - Regions
     - 32 a slot (16 blocks × 2 centers) of 26 × 26 samples
   * - Samples
     - 21,632 a slot, 43,264 for both slots, 432,640 bits at 10 bits
   * - Banks
     - 4 a slot, 8 in all, each ``mme_ram_sp`` of 64 words × 1,040 bits
       with at most 56 words written
   * - Macros
     - 5 × ``fakeram7_64x256`` a bank with 240 of 1,280 bits unused, 20 a
       slot, 40 in all
   * - Reference cache macros
     - 96 today (64 for the partitions, 32 for A and B), 136 with the rule
   * - Reads
     - the 4 banks of one slot in a cycle, 416 samples at the macros

Banking by block column as well would give each of 16 banks a 260-bit word.
That takes two 256-bit macros a bank, 64 in all, or five
``fakeregfile_64x64`` a bank, 160 in all. The single-port macros have no
write mask, so a word is written whole. The copy collects the first three
region rows of a word in an assembly register (780 flops) and writes the
word with the fourth. The two slots keep separate macros, as the A and B
banks do, so the copy into one slot never meets the reads of fractional
search in the other. Within a slot the block scans read only after the copy
has ended. An assertion checks that no block bank is written and read in
the same cycle.

One copy request names the partition, the slot, A, B0 to B3 and the block
list. The copy engine reads one partition row a cycle through the one read
path of the partition, as today, in the order given below. Candidate reads
keep their priority, but integer refinement issues none after its checks,
so the copy is never stalled.

.. list-table::
   :header-rows: 1
   :widths: 22 18 36 24

   * - Phase
     - Row reads
     - Order
     - Writes
   * - Region A
     - 80
     - rows 0 to 79
     - one row a cycle to the A and B banks
   * - Regions B0 to B3
     - 4 × 48
     - quadrant, then row
     - one row a cycle, then ``copy_ab_done``
   * - Block regions
     - 832
     - center, block row, region row 0 to 25, block column 0 to 3
     - one word per four reads to bank r mod 4, then ``copy_block_done``

Row r of block region (k, n) with center (cx, cy) is read at
x = 64 sx + 16 bx + cx − 5 and y = 64 sy + 16 by + cy − 5 + r, 26 columns
wide, with the frame clamping of every partition read. The field ``narrow``
of ``part_rd_t`` becomes a two-bit ``span`` of 80, 48 or 26 columns, so
that a block read enables at most three strips. Centers within the range put
every block region inside columns 64 sx − 69 to 64 sx + 132 and rows
64 sy − 37 to 64 sy + 100, within the window of section 5.

The block copy cannot usefully start when the token arrives. The candidate
checks read the partition in every one of their 448 cycles, and the read
path is the only way into the strips, so a copy placed ahead of the checks
would delay the ±4 scans by 832 cycles. Freeing strips one at a time gains
nothing in the worst case, because 32 regions at centers up to ±64 × ±32 can
touch all 14 strips, and a refill fetches every row across the whole
window.

Every SB token that the reference cache passes on with a partition advances
that partition's release count in ``mme_refcache_part`` exactly once, as it
does today. The count advances on ``copy_block_done`` for a token whose copy
request the engine has accepted, at about cycle 1,575 instead of about 740,
and on ``part_done`` for every other SB token. Integer refinement sends one
``part_done`` for every SB token, and the ring absorbs a ``part_done`` that
follows a ``copy_block_done`` with the ahead count that it keeps today. The
two release cases are given below.

.. list-table::
   :header-rows: 1
   :widths: 44 26 30

   * - SB token
     - Release count advances on
     - ``part_done`` sent
   * - Copy request accepted
     - ``copy_block_done``
     - in the next cycle, absorbed by the ring
   * - Killed before its copy request, or passed on without a search
     - ``part_done``
     - at the handoff, as today

A token killed before its copy request therefore frees its strips once its
pipeline has drained, and no strip stays pinned after a kill. The fills that follow a release are given below for a 10-bit job at 400
cycles of read latency, counting one fill beat a cycle from the release.

.. list-table::
   :header-rows: 1
   :widths: 32 20 24 24

   * - Case
     - Beats after the release
     - Last beat at about
     - Needed at about
   * - Next SB of the same session
     - 2 strips × 144 rows, 288
     - 2,265
     - 3,627, when that SB arrives
   * - First SB of the next SB row or of the next job
     - at most 288
     - 2,265
     - 3,627
   * - Partition change without a kill
     - 14 strips × 144 rows, 2,016
     - 3,990 alone, 4,700 beside the reads of the other SBs
     - 14,500, after three more SBs
   * - Partition change behind killed SBs
     - 2,016
     - 5,600 alone, 6,300 beside the reads of the other SBs, counted from
       an assignment at 3,199
     - 9,724 as measured below, so no window wait

The next SB of a session takes two of its four new strips from the spare
ring slots before the release, and the other two from the strips that the
release frees. At a row start or a job start the new window holds at most 9
strips and at most 9 are pinned, so again at most two strips wait. A token
that waits for a partition to be released is, without a kill, at least the
fourth SB behind the SB that releases it, because each of the other three
partitions is then held by a searched SB between the two, and an SB holds its
partition only until its own block copy ends. The one-period deadline of
row 3 of ``design_review.rst`` section 2 therefore applies only when the SBs
between are killed, which releases their partitions early. The figure of
4,700 lets the reads of the other SBs, about 930 beats in a period of 3,627
cycles, share the read channel, so the refill keeps about 74% of it and its
2,016 beats take about 2,710 cycles after the 400 cycles of latency.

Kills bring the next searched SB no closer to the SB ahead of them. Every
stage passes a killed token on within a few cycles, but the tokens keep their
order (section 8.1). Only fractional search frees the four source slots, one
per SB token in token order, and it takes no token into its two banks while
both hold SBs ahead. The killed tokens therefore keep their source slots until
the searched SB ahead of them has left fractional search. The next searched
SB is assigned its partition only when it reaches the head of the reference
cache, behind killed tokens that wait there for a source slot, and it enters
the source unit only once a slot is freed. It then needs its source fetch,
averaging, window fetch and coarse scan before integer refinement, and its
fill runs from the assignment, not from the release.

The table below gives the times measured in ``refill_wait_behind_aborts``
with the memory model's usual stall of one due read beat in five, from a
trace of a copy of the case that was not kept (``verification.rst`` section
5.8). Three killed SBs of sessions 2 to 4 lie between SB a of session 1 and
SB e, which is SB (2, 1) of session 0, at 400 cycles of read latency. The
cycles count from the window check of SB a.

.. list-table::
   :header-rows: 1
   :widths: 76 24

   * - Event
     - Cycle
   * - Kills of sessions 2 to 4
     - 1,342 to 1,352
   * - ``copy_block_done`` of SB a, which releases its partition
     - 1,566
   * - The SB ahead of SB a leaves fractional search, the last killed token
       leaves the reference cache, and SB e is assigned SB a's partition
     - 3,199
   * - SB a leaves integer refinement
     - 3,626
   * - SB a leaves fractional search, and SB e enters the source unit
     - 6,826
   * - The killed tokens leave integer refinement, where they waited for a
       bank of fractional search
     - 6,914 to 6,992
   * - SB e leaves the source unit after its fetch and averaging
     - 8,126
   * - SB e's window fetch ends and its coarse scan starts
     - 9,094
   * - SB e passes its window check at once
     - 9,724

No stage ran a schedule of its own for a killed token. None of the three was
averaged after its kill, scanned by coarse search, checked by integer
refinement or searched by fractional search. Each was offered to the next
stage within a few cycles of reaching the head of its stage and waited only
for that stage to take it. SB e thus reaches integer refinement about 2.7
periods of 3,627 cycles after SB a, where this section had estimated one
period and a window wait of about 360 cycles alone or 1,070 beside the other
reads. Its refill has about 6,500 cycles and needs about 2,420 alone or 3,110
beside the other reads, so a window wait behind kills arises only when the
read channel is much slower during the refill. ``refill_wait_behind_aborts``
makes it so by holding back four due beats in five. With fewer killed tokens
between, SB e would find a source slot sooner. Neither that case nor a smaller
range was run. The wait has no fixed bound, because it grows with the read
latency and the traffic of the other sessions, so the top-level testbench
bounds it by the refill instead (section 11.5.7). A wait adds once to the
period of the SB that meets it.

The later release costs time only when the scans are short. With a small
range the next SB's window is complete about 690 cycles after the release,
so an SB period cannot fall below about 2,265 cycles at 400 cycles of
latency, against about 1,430 today. Jobs at full range, such as the
acceptance jobs, are not affected.

The copy engine and integer refinement share the handshakes of a copy as
follows, whatever the kill code (ABORT, a fault or a session reset).

* The engine accepts a request only when it is idle, and gives exactly one
  ``copy_ab_done`` and then one ``copy_block_done`` for every request that
  it accepts. When an abort ends the copy of A and Bq, the two pulses come in
  the same cycle.
* The engine issues no read in a cycle in which ``copy_abort`` is high. Every
  read is one row, so the copy ends at a row boundary, and the engine writes
  the rows of A and Bq and the whole block words already read before its
  pulses, at most 3 cycles after ``copy_abort`` rises.
* The engine ignores ``copy_abort`` while it holds no request and after it
  has issued its last block read. A late abort therefore changes neither the
  writes nor the pulses of the copy.
* Integer refinement raises the copy request only for a token that is not
  killed, and holds it until the engine accepts it whatever kill comes
  meanwhile, as the handshake requires. The engine is idle whenever a request
  is raised, because the token ahead left only after its
  ``copy_block_done``, so the request is accepted in the cycle it is raised.
  The token is counted as copied from that acceptance, and as killed before
  its request otherwise.
* Integer refinement holds ``copy_abort`` high while its token is killed and
  its copy runs, from the cycle after acceptance up to the cycle before
  ``copy_block_done_i``, and drops it in the cycle of ``copy_block_done_i``.
* A copied token sends ``part_done`` in the cycle after
  ``copy_block_done_i`` and leaves its drain only after that pulse, so the
  region slot is freed at the handoff and never while the copy writes it.
  Any other SB token sends ``part_done`` at its handoff and waits for no
  copy pulse.

The outcome of a kill of the SB in integer refinement depends on the cycle of
the kill pulse, as given below. The cycles are those of the full-range
schedule of section 11.5.

.. list-table::
   :header-rows: 1
   :widths: 28 14 20 22 16

   * - Kill pulse
     - Copy request
     - ``copy_abort``
     - Copy pulses
     - Partition free after the kill
   * - Before the request is raised, in the window check, the candidate
       checks, the ranking or the slot wait
     - none
     - never raised
     - none
     - at the handoff
   * - In the cycle in which the request is raised and accepted (about
       465)
     - accepted
     - from the cycle after acceptance
     - both in one cycle, within 3 cycles of ``copy_abort``
     - at most 6 cycles
   * - In the copy of A and Bq, while reads of it remain (about 466 to 737)
     - accepted
     - from the kill
     - both in one cycle, within 3 cycles
     - at most 5 cycles
   * - In the block copy, while block reads remain (about 740 to 1,572)
     - accepted
     - from the kill
     - ``copy_block_done`` within 3 cycles, ``copy_ab_done`` having come
       as scheduled
     - at most 5 cycles
   * - After the last block read, up to the cycle before
       ``copy_block_done`` (about 1,573 and 1,574)
     - accepted
     - high, ignored by the engine
     - ``copy_block_done`` as scheduled
     - at most 5 cycles
   * - In the cycle of ``copy_block_done`` or later
     - accepted
     - never raised
     - none after it
     - at most 2 cycles, or already free

The partition must be free at most 8 cycles after a kill pulse that comes
during a copy, and these rules free it after at most 6. A kill of another
session does not touch the copy. A reset of the block clears the engine's
control state. Regions left half written by an abort or a reset are rewritten
before they are read, because every copy writes every row that its scans
read.

Integer refinement and fractional search read the region slots through the
two ports of today, port a for refinement and port b for fractional search,
always on different slots. The request ``region_rd_req_t`` gains two fields,
as given below.

.. list-table::
   :header-rows: 1
   :widths: 14 8 78

   * - Field
     - Bits
     - Use
   * - ``slot``
     - 1
     - region slot
   * - ``region``
     - 3
     - ``RegionA`` (0), ``RegionB0`` to ``RegionB3`` (1 to 4), and the new
       ``RegionK`` (5) for one block region and ``RegionKRow`` (6) for the
       four block regions of a block row
   * - ``pair``
     - 1
     - set only with ``RegionB0`` or ``RegionB2``
   * - ``second``
     - 1
     - new, selects K1 instead of K0 with ``RegionK`` and ``RegionKRow``
   * - ``block``
     - 4
     - new, block k with ``RegionK``, and the block row in bits 3:2 with
       bits 1:0 zero for ``RegionKRow``
   * - ``row``
     - 7
     - first of the four region rows, at most 22 for a block region

The response is ``region_rows_t`` (4 rows of 80 samples) 2 cycles after the
request, with one request a cycle on each port and no backpressure. The
response register selects between the A and B banks and the block banks, so
the response still leaves a register. The two new forms are given below.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Region
     - Reader
     - Sample c of row i
   * - ``RegionK``
     - fractional search
     - column c of region (``block``, ``second``) at region row ``row`` + i
       for c = 0 to 25, and no meaning for c of 26 or more
   * - ``RegionKRow``
     - integer refinement
     - for c = 4 + 18 bx + j with j = 0 to 17, column 4 + j of region
       (4 by + bx, ``second``) at region row ``row`` + i, and no meaning
       for the other samples

The ports between the reference cache and integer refinement change as
given below.

.. list-table::
   :header-rows: 1
   :widths: 24 14 20 42

   * - Port of ``mme_refcache``
     - Direction
     - Type
     - Change
   * - ``copy_req_i``
     - input
     - ``copy_req_t``
     - adds ``blocks`` (``block_centers_t``, 512 bits)
   * - ``copy_ab_done_o``
     - output
     - ``logic``
     - replaces ``copy_done_o``, one pulse per accepted request when A and
       B0 to B3 are written or the copy stopped
   * - ``copy_block_done_o``
     - output
     - ``logic``
     - new, one pulse per accepted request when the block regions are
       written or the copy stopped, which releases the SB's strips
   * - ``copy_abort_i``
     - input
     - ``logic``
     - new, level, stop at the next row, ignored with no request or no
       read left

The copy engine adds about 1,310 flops (the block list, the assembly
register and its counters), and the storage adds the 40 macros above.

11.5.3 Integer refinement
~~~~~~~~~~~~~~~~~~~~~~~~~

The block scans run after the ±4 scans, with the four blocks of a block row
side by side in the four 16-column quarters of the integer array and four
rows a cycle. One position of a block row takes four row groups, and the
scans take 2 centers × 4 block rows × 9 positions × 4 groups = 288 cycles
in the order given below.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Loop, outer first
     - Range
     - Read
   * - Center n
     - K0, then K1
     - ``second`` = n
   * - Block row by
     - 0 to 3
     - ``block`` = 4 by, source rows from 16 by
   * - Position (dx, dy)
     - raster from (−1, −1) to (1, 1)
     - region rows from 5 + dy
   * - Row group g
     - 0 to 3
     - ``RegionKRow`` at row 5 + dy + 4 g, source row 16 by + 4 g

Quarter bx takes the vector K_n(4 by + bx) + (dx, dy), its own cost and its
own live bit. It reads lane 4 + 18 bx + (dx + 1) + c for array column 16 bx +
c, which is the shift select of region A at step 2 bx + dx + 1 (0 to 8), so
the shift multiplexer gains no input. The metadata that travels with a read
therefore carries four vectors, four live bits, four region codes and four
cost terms instead of two, and a shift for each quarter. The unit has four
``mme_intref_cost`` instances instead of two. The SAD tree gives the 16×16
sums of the block row and its 8×8 sums, and the 32×32 and 64×64 sums of a
block pass are ignored. The schedule is fixed. A position outside the range
for a block clears that quarter's live bit and still takes its cycles.

Each 16×16 and 8×8 partition keeps one running best under the key of
section 6.5 of the interface specification, which ``make_key`` packs as J,
then C, then vy, then vx into one unsigned compare. A pass replaces the held
entry only with a strictly lower key. Because the order is total and equal
keys mean equal vectors, the result is the best vector of the union of the
square of A, the square of Bq and the block squares of K0(k) and K1(k),
whatever the order of the passes and however the squares overlap. The 32×32
and 64×64 partitions keep their present evaluated sets.

The region code is stored with each winner, and ``part_result_t.region``
grows to the 2-bit ``part_region_e`` given below. The code names the first
of the four squares that contains the vector, which is also the first pass
that evaluated it, because every square is scanned in full.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Code
     - Value
     - Condition
   * - ``PartRegionA``
     - 0
     - within ±4 of A
   * - ``PartRegionB``
     - 1
     - otherwise within ±4 of Bq of the partition's quadrant
   * - ``PartRegionK0``
     - 2
     - otherwise within ±1 of K0(k)
   * - ``PartRegionK1``
     - 3
     - otherwise

A pass replaces a held entry only with a strictly lower key, and every
vector of a square scanned before it was already evaluated with the same
key. The winner of a pass therefore lies outside every earlier square, and
the scan issues each pass with its own code: A for the pass around A, B for
a quadrant pass, and K0 or K1 for a block pass. The quadrant passes follow
the pass around A, which evaluates every vector of its square on all 85
partitions, so a quadrant-pass vector inside that square can never replace
the held entry. The 64×64 partition sees the pass around A only and always
has code A.

The first block scan read is issued in the cycle after the later of the last
±4 scan read and ``copy_block_done_i``, and never before that pulse. The ±4
scans and the block copy both start at about cycle 740 and the block copy
takes 835 cycles, so the block scans wait whenever the ±4 scans take fewer
than 835 cycles, by the difference. The wait is allowed and is counted in
the cycles of the SB. A ±4 scan position takes 16 cycles for A and 8 for
each quadrant row of B, and a square clipped by the range skips the
positions outside it. The wait in a few cases is given below, estimated from
these counts.

.. list-table::
   :header-rows: 1
   :widths: 46 32 22

   * - Case
     - ±4 scan cycles
     - Block wait
   * - Full squares of A and every Bq
     - 81 × 16 + 2 × 81 × 8 = 2,592
     - none, the pulse comes about 1,760 cycles before the last ±4 read
   * - A and every Bq at one corner of the full range, or any centers at
       RANGE_X = RANGE_Y = 2
     - 25 × 16 + 2 × 25 × 8 = 800
     - 35
   * - RANGE_X = RANGE_Y = 1
     - 9 × 16 + 2 × 9 × 8 = 288
     - 547
   * - RANGE_X = RANGE_Y = 0
     - 16 + 2 × 8 = 32
     - 803

An SB that waits still ends sooner than one with full squares, so the wait
never sets the period of a full-range job. With full squares integer
refinement takes 448 + 272 + 2,592 + 288 = 3,600 counted cycles per SB, and
about 3,627 with the 27.1 cycles by which ``make test-intref`` measures more
than the 3,312 counted today.

The ports of ``mme_intref`` change as given below.

.. list-table::
   :header-rows: 1
   :widths: 26 12 22 40

   * - Port
     - Direction
     - Type
     - Use
   * - ``in_blocks_i``
     - input
     - ``block_centers_t``
     - from coarse search, valid with ``in_tok_valid_i``
   * - ``copy_ab_done_i``
     - input
     - ``logic``
     - replaces ``copy_done_i``, starts the ±4 scans
   * - ``copy_block_done_i``
     - input
     - ``logic``
     - ends the copy and allows the block scans, and sends ``part_done``
       in the next cycle
   * - ``copy_abort_o``
     - output
     - ``logic``
     - high while the token is killed and its copy runs, low in the cycle
       of ``copy_block_done_i``
   * - ``out_blocks_o``
     - output
     - ``block_centers_t``
     - to fractional search, valid with ``out_tok_valid_o``

The unit adds about 3,700 flops, estimated as 512 for the held list, 512 for
the list in the output buffer, 1,440 for the per-block differences (five
differences of 18 bits for each block), about 1,200 for the metadata, which
grows by about 100 bits in about twelve registers, and 80 for the wider
region codes.

11.5.4 Fractional search
~~~~~~~~~~~~~~~~~~~~~~~~

Fractional search reads the windows of each partition from the region that
its result's code names, as given below. Block k of a 16×16 partition p is
p − 5, and block k of an 8×8 partition p is 4 (i >> 4) + ((i & 7) >> 1) with
i = p − 21. The 64×64 partition always has code A, and a 32×32 partition has
A or B.

.. list-table::
   :header-rows: 1
   :widths: 16 26 14 10 20 14

   * - Code
     - Region read
     - Center
     - Margin
     - Block offset in the region
     - Origin limit
   * - A
     - ``RegionA``
     - A
     - 8
     - 8 × block x
     - 64
   * - B
     - Bq of the quadrant
     - Bq
     - 8
     - 8 × (block x & 3)
     - 32
   * - K0
     - ``RegionK``, block k, ``second`` 0
     - K0(k)
     - 5
     - 8 × (block x & 1)
     - 10
   * - K1
     - ``RegionK``, block k, ``second`` 1
     - K1(k)
     - 5
     - 8 × (block x & 1)
     - 10

Block x is the column of an 8×8 block in the SB, from 0 to 7, as in
``mme_frac_window``. Along each axis
the window origin is the block offset plus ⌊(v − s) / 8⌋ − center +
margin − 3, so the walker's base term is + 5 for A and B as today and + 2 for
a block region, and an origin past the limit is clamped as today. The read
request of a block region sets ``region`` to ``RegionK``, ``block`` to k,
``second`` from the code and ``row`` to the origin row + 4 g for the four
row groups, with ``pair`` clear. A block takes four reads as before, so the
3,072 counted cycles per SB do not change.

Fractional search takes ``in_blocks_i`` (``block_centers_t``) with its input
token and keeps it with the token in each of its two banks, 1,024 flops. The
walker selects the center of a code K0 or K1 from that list by the
partition's block. The region field of the partition state grows to 2 bits,
which its register-file macros hold without another macro.

11.5.5 Cycle budget
~~~~~~~~~~~~~~~~~~~

The budget with the block copy overlapped is given below. The measured
figures name their make target, and the others are estimates from the
counts of this section.

.. list-table::
   :header-rows: 1
   :widths: 34 24 22 20

   * - Figure
     - Quadrant rule
     - With the rule
     - Basis
   * - Integer refinement per SB at full range
     - 3,339.1 (``make test-intref``)
     - about 3,627
     - 288 block scan cycles added
   * - Block copy
     - none
     - 832 row cycles, hidden
     - ends about 1,760 cycles before the ±4 scans
   * - Fractional search per SB
     - 3,072 counted, 3,112 (``make test-frac``)
     - unchanged
     - four reads a block
   * - Per SB-reference, acceptance jobs
     - 3,262.6 (``make accept``)
     - about 3,551
     - 288 added
   * - Limit per SB-reference
     - 4,387
     - 4,387
     - specification
   * - Partition release after the token arrives
     - about 740
     - about 1,575
     - read cycles and latencies of section 11.5
   * - Live start after a doorbell (use case 2)
     - 34,521 (``make fairness``)
     - about 37,500
     - if the wait scales with refinement time, limit 40,000, holds of
       section 8.4.1 not included

Integer refinement still bounds the pipeline, about 515 cycles ahead of
fractional search. The acceptance average keeps about 836 cycles below the
limit, or about 760 if integer refinement set every period. The live start
estimate keeps about 2,500 cycles below its limit, against 5,479 today, and
must be measured again.

11.5.6 Specification text
~~~~~~~~~~~~~~~~~~~~~~~~~

The text below is to be added to ``interface.rst`` when the RTL lands,
together with the reference model's change of its specified search to this
rule. Until then the specification is not changed.

    Sections 6.2 and 6.3 write the averaged source plane as AS and the
    replicated averaged reference as AR, in place of A and RA, so that A
    names only the refinement center of section 6.6.

    Section 6.3 gains the text below after the quadrant candidates.

    Each 16×16 block k of the SB, k = 4 by + bx with block row by and block
    column bx from 0 to 3, also ranks the offsets by a sum of its own. The
    block covers i from 4 bx to 4 bx + 3 and j from 4 by to 4 by + 3.

    .. code-block:: text

       BSAD(k, dx, dy) = sum over i, j of the block with 16 sx + i < AW and 16 sy + j < AH of
                         | AS(16 sx + i, 16 sy + j) − AR(16 sx + i + dx, 16 sy + j + dy) |

    A block sum is below 2^14 at 10 bits. For each block the offsets are
    ordered by BSAD(k), ties going to the lower dy and then the lower dx.
    The first offset (dx, dy) gives the block center
    ``K0(k) = (4 dx, 4 dy)`` and the second gives K1(k) in the same way,
    both in full pel. When CX = CY = 0 only one offset exists and
    K1(k) = K0(k). A block that lies wholly outside the averaged frame has
    every sum 0, so its centers are the first two offsets of the order.

    Section 6.6 gains the text below after the definition of the square of
    a center.

    Each block k has the block centers K0(k) and K1(k) of section 6.3. The
    block square of a block center (cx, cy) contains every full-pel vector
    (ix, iy) that lies within the range and within ±1 of the center.

    .. code-block:: text

       |ix| ≤ RANGE_X  and  |iy| ≤ RANGE_Y  and  |ix − cx| ≤ 1  and  |iy − cy| ≤ 1

    The table of evaluated sets becomes the one below.

    .. list-table::
       :header-rows: 1
       :widths: 40 60

       * - Partitions
         - Evaluated set
       * - 64×64
         - Square of A
       * - 32×32 of quadrant q
         - Square of A and square of Bq
       * - 16×16 of block k in quadrant q, and every 8×8 inside it
         - Square of A, square of Bq, and the block squares of K0(k) and
           K1(k)

    A vector that lies in more than one of these sets is the same vector
    with the same J, so overlaps never change a choice.

    The last paragraph of section 6.6 is replaced by the one below.

    Every final integer vector therefore lies within ±4 of A, within ±4 of Bq
    for a partition of quadrant q, or within ±1 of K0(k) or K1(k) for a 16×16
    or 8×8 partition of block k. Fractional refinement moves a vector by at
    most 7/8 pel and the filter reaches 3 samples left or above and 4 right or
    below, so the reference samples of a partition lie in an 80×80 region at
    A, in a 48×48 region at Bq, or in a 26×26 region at a block center (cx,
    cy) whose first sample is (64 sx + 16 bx + cx − 5, 64 sy + 16 by + cy −
    5).

11.5.7 Tests
~~~~~~~~~~~~

Each unit test compares against the reference model's block rule
(``quality --rule block16 --radius 1 --centers 2`` selects the same search)
or against its own model of the storage, never against the design. The
checks that each test must add are given below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - ``make test-coarse``
     - The 32 block centers of every SB equal the model's on random planes
       and the present cases. Directed SBs with equal block sums at (1, −1)
       and (−1, 0) give K0 = (4, −4) and K1 = (−4, 0), and further ones
       cover three equal sums, a block wholly outside the averaged frame,
       CX = CY = 0 and the full range. Every scan takes the cycles given in
       section 11.5.1.
   * - ``make test-refcache``
     - Every block region sample read back on both ports, in both forms,
       equals R at its clamped frame position, for centers at the range
       limits and SBs at every frame edge. A copy makes 272 and then 832
       partition reads, with one block word per four reads. Assertions hold
       that every accepted request gives exactly one ``copy_ab_done`` and
       then one ``copy_block_done``, that every SB token passed on with a
       partition advances its release count exactly once, that no block bank
       is written and read in one cycle, that copy reads stay in the window
       mask and that a block read's row is at most 22. The strips of a copied
       SB are released at ``copy_block_done``, those of an SB without a copy
       at its ``part_done``, and the next SB's fill waits for that release.
       ``copy_abort`` at random rows stops the reads in the cycle it rises.
       It gives both pulses in one cycle within 3 cycles in the copy of A
       and Bq, and ``copy_block_done`` alone within 3 cycles in the block
       copy. Directed cases raise ``copy_abort`` in every cycle from 3 before
       to 3 after the acceptance of a request, ``copy_ab_done`` and
       ``copy_block_done``, and with no request, and check the outcomes of
       section 11.5.2. A block reset in mid-copy is followed by a correct
       copy of the next SB. Port b reads the other slot throughout a copy.
   * - ``make test-intref``
     - The 85 results and their region codes equal the model's, on random
       SBs and the quadrant motion cases, with block squares clipped by the
       range, K1 = K0, block vectors that tie with vectors of A or Bq, and
       partitions outside the frame. The testbench's copy model gives
       ``copy_block_done`` 835 cycles after ``copy_ab_done`` and follows the
       rules of section 11.5.2 on ``copy_abort``. Assertions hold that no
       block scan read is issued before ``copy_block_done_i`` and that the
       first comes in the cycle after the later of the last ±4 scan read and
       ``copy_block_done_i``. The test reports cycles per SB (about 3,627
       estimated) and the block wait of every SB, its total and its maximum.
       Directed SBs with A and every Bq at each corner of the full range, and
       SBs at RANGE_X = RANGE_Y = 0, report waits of about 35 and 803 cycles
       estimated. Kills in every cycle from 3 before to 3 after the
       request's acceptance, ``copy_ab_done`` and ``copy_block_done`` give
       the outcomes of section 11.5.2, with ``part_done`` within 8 cycles of
       a kill during a copy, exactly one ``part_done`` per SB token, no
       ``copy_abort`` outside a running copy, and no handoff of a copied
       token before ``copy_block_done``. Every block-pass winner must carry
       the code of its pass (section 11.5.3), decoded from differences that
       the testbench computes from its own model, and every quadrant-pass
       winner must lie outside the square of A and carry code B.
   * - ``make test-frac`` and ``make test-frac_interp``
     - The results equal the model's for partitions with codes K0 and K1,
       with windows at both edges of a block region (origin 0 and the clamp
       at 10). Assertions hold that a ``RegionK`` read names the partition's
       own block and a row of at most 22, and that no 64×64 or 32×32
       partition reads a block region. Cycles per SB do not change.
   * - ``make synth``
     - ``UNIT=coarse``, ``refcache``, ``intref`` and ``frac`` meet the
       1,876 ps period, and the reference cache maps to 136 macros.

The top-level cases below cover kills in both copy phases and before the
copy request, and a refill after kills.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Setup and checks
   * - ``abort_during_block_copy``
     - Two sessions search full-range jobs. The testbench writes ABORT for
       session 1 at a fixed delay after ``copy_ab_done`` of one of its SBs,
       so that the kill lands in the block copy. Three more sessions then
       start, so that a fifth takes session 1's partition. The aborted job
       completes with ABORTED and its later jobs with FLUSHED, the partition
       is released within 8 cycles of the kill (reference cache assertion),
       session 2's records are byte-identical to its run alone, the new
       owner's records match the model, and at the end no partition is in
       use and the copy engine is idle.
   * - ``reset_during_ab_copy``
     - As above with a session reset of session 1 that lands in the copy of
       A and Bq. Session 1 reaches IDLE with no completion for the reset
       jobs, and the same release, isolation and end checks hold.
   * - ``fault_before_copy_request``
     - Session 1 takes a read fault that kills one of its SBs in the
       candidate checks, before its copy request. Session 1 keeps its
       partition, is resumed and runs a full job. The faulted job completes
       with the fault's code and its later jobs with FLUSHED, the killed SB
       releases its strips at its ``part_done``, the next job's records match
       the model, and at the end no strip is pinned.
   * - ``aborts_before_refill``
     - Sessions 1 and 5 search full-range 10-bit jobs at 400 cycles of read
       latency, and sessions 2 to 4 have one SB each between an SB of
       session 1 and the first SB of session 5. The three are aborted late
       in the block copy of that SB of session 1, so that session 5 takes a
       partition freed then. The test reports session 5's window wait, if
       any, and checks it against the bound below,
       and the records of sessions 1 and 5 match the model.

``make accept`` must give an average within 4,387 cycles per SB-reference
(about 3,551 estimated), ``make quality`` must find all eight acceptance
jobs within 4% on the RTL's records, and ``make fairness`` must keep the
live start within 40,000 cycles. The top-level testbench also reports every
wait of integer refinement for its window after a partition change. A wait
without a kill is reported and does not fail the run, because a session's
first SB on an idle engine always waits for its fill. A wait after kills
fails the run when it ends more than L + 2,016 + B + S + A + 16 cycles after
the reference cache assigns the partition to the waiting SB's session. L is
the largest read latency of the memory model, 2,016 the beats of a full
10-bit refill, B the read beats of other transfers that the read channel
carried in between, S the cycles in which the memory model held back a due
read beat, A the cycles in which a read address waited for ARREADY before
the first fill read was accepted, and the 16 cycles cover the issue of the
fill and the window check
(``verification.rst`` section 5.8). The bound holds
while OUT_MIN is at least its reset value. In ``aborts_before_refill`` it
allows a wait of about 1,180 cycles.

11.5.8 Review findings
~~~~~~~~~~~~~~~~~~~~~~

The findings of ``design_review.rst`` section 3 are fixed in sections
11.5.2, 11.5.3 and 11.5.7, and that section gives the change for each. The
findings of its section 2 are settled in this design as given below.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Row
     - Decision
   * - 1
     - The block copy overlaps the ±4 scans by construction, because it
       follows the copy of A and Bq in the same request and ends about
       1,760 cycles before the ±4 scans with full squares. Shorter scans
       wait for it (sections 11.5 and 11.5.3).
   * - 2
     - The block regions have 8 banks of their own, by slot and row modulo
       4, with the four block columns side by side in a 1,040-bit word, 40
       macros of 64 × 256 bits (section 11.5.2).
   * - 3
     - The block copy stays after the copy of A and Bq, because the checks
       leave no partition read cycle idle. The release at about 1,575 lets
       the next SB's two late strips arrive about 1,360 cycles early, and a
       refill after a partition change serves an SB at least four behind,
       so only a kill can cause a window wait. The SB behind the kills
       reaches integer refinement about 2.7 periods after the SB ahead, so
       a full refill ends before it arrives unless the read channel is
       slowed, and the top-level testbench bounds such a wait by the refill
       (sections 11.5.2 and 11.5.7).
   * - 4
     - ``copy_abort`` ends either copy phase at a row boundary, every
       accepted request gives exactly one ``copy_ab_done`` and one
       ``copy_block_done``, and the partition is released at most 8 cycles
       after a kill pulse during a copy, 6 in this pipeline
       (section 11.5.2).
   * - 5
     - The two slots take 43,264 samples in 40 macros, and the block read
       passes 288 samples (18 columns of 4 regions in 4 rows) to
       refinement and 104 to fractional search through the present
       320-sample response (section 11.5.2).
   * - 6
     - The specification text names the tie rule (lower dy, then lower dx)
       and renames the averaged planes AS and AR (section 11.5.6).

11.5.9 Measured figures and departures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The four units were built as this section designs them. The table below
gives the figures measured on the RTL against the estimates above.

.. list-table::
   :header-rows: 1
   :widths: 40 22 38

   * - Figure
     - Estimate
     - Measured
   * - Coarse scan cycles per SB
     - unchanged
     - unchanged, 621 at full range, and 622 since the SAD rows register
       their inputs (``make test-coarse``)
   * - Integer refinement per SB at full range
     - about 3,627
     - 3,626.0, of which 288 block scan cycles (``make test-intref``)
   * - Block wait, A and Bq at one corner of the full range
     - 35
     - 434 when Bq equals A, 0 when Bq lies one coarse step inside
       (``make test-intref``)
   * - Block wait, RANGE_X = RANGE_Y = 0
     - 803
     - 818 (``make test-intref``)
   * - Partition release after a kill during a copy
     - at most 6 cycles
     - at most 4 cycles (``make test-intref``), 3 cycles in the top-level
       cases (``verification.rst`` section 5.8)
   * - Fractional search per SB, full and quarter stop
     - unchanged
     - 3,112 and 2,088 (``make test-frac``)
   * - Per SB-reference, acceptance jobs
     - about 3,551
     - 3,522.3 (``make accept``)
   * - Reference cache macros
     - 136
     - 136 (``make synth UNIT=refcache``)
   * - Search quality, acceptance jobs
     - within 4% (model, 3.84% at worst)
     - 3.84% at worst, every job within 4% (``make quality``)

A quadrant Bq whose square is clipped to 5 × 5 at a corner of the range
equals A, so its quadrant rows are not scanned and the ±4 scans are shorter
than the estimate assumed. That is why the corner wait exceeds the estimate.

Integer refinement no longer builds the per-block differences K − A, K − Bq
and K1 − K0 (1,440 flops), because a block pass takes the code of its own
pass (section 11.5.3). ``make test-intref`` decodes every block-pass winner
from differences that the testbench computes from its own model and requires
the code of its pass, and it fails when no winner is checked (912 winners
with the default seed). Without the differences ``mme_intref_block`` holds
no register, and the port budgets of ``syn/constraint.sdc`` are given from a
register's clock pin, so the module can no longer be synthesized alone.
Before the change it gave 16,039 cells, 1,440 flops and +402.4 ps
(``make synth UNIT=intref MODULE=intref_block``). The table below compares
``mme_intref_scan``, the smallest module that contains it, before and after
the change, each measured with
``make synth UNIT=intref MODULE=intref_scan``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Before
     - After
     - Saved
   * - Cells
     - 20,848
     - 6,751
     - 14,097
   * - Flops
     - 1,933
     - 493
     - 1,440
   * - Worst setup slack, slow corner
     - +618.3 ps
     - +748.9 ps
     - 130.6 ps gained

The quadrant passes no longer decode their code either. ``mme_intref_scan``
held the offset Bq − A of each quadrant (72 flops) and gave a quadrant-pass
vector code A when it lay within ±4 of A. It now gives code B to every
quadrant pass (section 11.5.3), and no port of the module served the decode
alone. ``make test-intref`` checks that every quadrant-pass winner lies
outside the square of A by the testbench's own model and carries code B at
the unit's output, and it fails when no winner is checked (1,037 winners
with the default seed). The table below gives ``mme_intref_scan`` before and
after this change, each measured with
``make synth UNIT=intref MODULE=intref_scan JOBS=2`` under
``/usr/bin/time -v`` on a machine shared with other runs. The peak memory is
that of the largest single process.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Before
     - After
     - Saved
   * - Cells
     - 6,751
     - 6,082
     - 669
   * - Flops
     - 493
     - 421
     - 72
   * - Worst setup slack, slow corner
     - +748.9 ps
     - +731.2 ps
     - 17.7 ps lost
   * - Wall time
     - 35.4 s
     - 27.3 s
     -
   * - Peak memory
     - 311 MB
     - 308 MB
     -

With both decodes removed, the whole unit gives 172,083 cells, 19,852 flops
and +573.7 ps (``make synth UNIT=intref``), against 188,384 cells, 21,364
flops and +578.9 ps in its last run before the change. That run also
predates the job-order re-code of section 8.1, which the unit applies to the
job-ends it holds, so the 16,301 cells between the two runs are not all
from the decodes. The 1,512 flops are.

The worst path of both builds runs from the input ``group_i`` to the
metadata register, and both meet the period of 1,876 ps.

The RTL departs from the design above in one point, which does not change
a result. An abort that stops the block copy within a bank word drops the
one to three region rows held in the assembly register, because the block
macros have no write mask. Only whole words and the rows of A and Bq read
before the abort are written. The dropped rows belong to a killed SB, whose
regions are never read.

12 Rectangular partitions
=========================

A job with RECT set also searches the six rectangular sizes that halve a
square of 16×16 or more (64×32, 32×64, 32×16, 16×32, 16×8 and 8×16), which
are 84 partitions an SB beside the 85 squares, numbered 85 to 168 as
section 5.4 of the interface specification gives. The 8×4 and 4×8 sizes of
VP9 are left out, because an 8×8 block is the smallest unit of both SAD
arrays. A job with RECT clear runs exactly as before the change, with the
same records, the same memory traffic and the same cycles, because every
added path is selected by the flag that the job's tokens carry.

Each rectangle halves one square, its parent, and takes the parent's
evaluated set in integer refinement. Its fractional candidates come from
work that the squares already do (section 12.2), so a RECT job adds no scan
cycle to integer refinement and no region read to fractional search.

12.1 Interfaces between the units
---------------------------------

The change to the shared definitions of ``mme_pkg`` and to the streams
between units is given below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Change
   * - ``job_params_t.rect``
     - One bit, copied from descriptor word 0 bit 6 at admission, carried by
       every token of the job
   * - desc to sched
     - ``sess_rect[s]``, the RECT flag of the job whose SBs
       ``sess_avail[s]`` counts (section 12.3)
   * - intref to frac, frac to result
     - 169 ``part_result_t`` beats in index order for a searched SB of a
       RECT job, 85 otherwise
   * - Record write
     - 44 beats at ``RECORD_ADDR + 1,408 × sb_index`` for a RECT job,
       24 beats at ``RECORD_ADDR + 768 × sb_index`` otherwise
   * - Constants
     - ``NumRects`` = 84, ``NumPartsRect`` = 169, ``PartIdxRectW`` = 8,
       ``RecordBeatsRect`` = 44, ``BeatsPerSbRect`` = 988

12.2 Fractional candidates and search quality
---------------------------------------------

A full three-step search on the 84 rectangles would add 384 block
evaluations to each of the 24 candidates, 9,216 an SB, which is 4,608 more
cycles on the two lanes and a period near 7,700 cycles. The stage is bound
as much by its region reads as by its lanes, because a block's 15-row window
takes four region reads, which serve all eight neighbours of a step. An
evaluation of a single vector on a block therefore costs four read cycles.
A rectangle's candidates are taken from work that the squares already do,
as listed below.

#. Its own integer result vR, with the SAD from integer refinement.
#. Every neighbour that its parent evaluates at each of the parent's steps,
   with the rectangle's SAD summed from the block SADs of its own blocks.
   These neighbours always have a nonzero phase, and vR is the best integer
   vector of the rectangle's evaluated set, so no other integer vector is
   needed. QUARTER_STOP limits this item to the parent's first two steps.
#. For the 64×32, 32×64, 32×16 and 16×32 sizes only, the final vector of
   each of its two children, evaluated on the other child's blocks and added
   to the child's own final SAD. A child's vector is taken only when the
   child is valid and its code names a region that holds the whole
   rectangle (code A for any rectangle, code B for a rectangle inside that
   quadrant).

Items 1 and 2 cost no region read. Item 3 costs a pass of at most 384
region reads after the squares' last step (sections 12.5.6 and 12.5.7),
and the 16×8 and 8×16 sizes never take it, because their 128 single-vector
block evaluations would cost 512 read cycles.

The rule was chosen from the reference model's figures before any RTL was
written. ``make quality-rules`` grades the model's own search with RECT set
on every acceptance job, under items 1 and 2 and under all three items. The
table below gives the mean SAD of the reported vectors above the exhaustive
search of each partition, for the squares, the rectangles alone and all 169
partitions, against the 4% target.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Job
     - Items 1 and 2
     - Items 1 to 3
   * - testsrc2 8-bit, 3 from 2, regular
     - 3.52, 5.86, 4.92
     - 3.52, 5.79, 4.88
   * - testsrc2 10-bit, 3 from 2, sharp
     - 3.84, 6.03, 5.15
     - 3.84, 5.98, 5.12
   * - testsrc2 10-bit, 3 from 1, smooth, quarter stop
     - 2.21, 7.86, 5.59
     - 2.21, 7.78, 5.54
   * - testsrc2 10-bit, 3 from 0, bilinear
     - 3.35, 13.43, 9.31
     - 3.35, 13.32, 9.24
   * - mandelbrot 8-bit, 3 from 2, smooth
     - 0.18, 0.49, 0.37
     - 0.18, 0.43, 0.33
   * - mandelbrot 8-bit, 3 from 1, bilinear, quarter stop
     - 0.57, 0.90, 0.76
     - 0.57, 0.84, 0.73
   * - mandelbrot 8-bit, 3 from 0, sharp
     - 0.58, 1.43, 1.07
     - 0.58, 1.40, 1.05
   * - mandelbrot 10-bit, 3 from 2, bilinear, quarter stop
     - 0.44, 0.61, 0.54
     - 0.44, 0.58, 0.52

Neither rule meets the target on the four testsrc2 jobs, where the
rectangles alone miss by 1.8 to 9.3 points. The rule with all three items is
therefore built, within the budget of section 12.7, and the miss is listed
in ``known_issues.rst`` with both rules' figures. Item 3 gains at most 0.11
points, because most of the excess lies at integer pel. A rectangle shares
its parent's evaluated set, and its own exhaustive best often lies outside
it, so no choice among fractional candidates reaches it. The squares keep
their figures, since the rectangles change none of their choices.

12.3 Descriptor engine and scheduler
------------------------------------

The descriptor engine decodes RECT from bit 6 of descriptor word 0 in the
validation stage of ``mme_desc_fetch``. The bit is no longer part of the
reserved field, and bits [23:7] must still be 0. RECT is written with the
other job parameters into ``job_params_t.rect`` in the job parameter RAM, so
every SB token and job-end token of the job carries it. The engine stores
RECT AND SEARCH_EN, so a job without SEARCH_EN carries RECT clear and is
charged as any other job of its kind.

The scheduler reads no job parameters, so the engine also keeps RECT per
session beside the SB counts that ``sess_avail`` is made from. The flops
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Register
     - Flops
     - Use
   * - ``rect_q``
     - 32
     - RECT of the current job, the job whose SBs ``sbs_left`` counts
   * - ``pend_rect_q``
     - 32
     - RECT of the admitted job behind it, the job of ``pend_total``
   * - ``sess_rect_q``
     - 32
     - ``sess_rect_o``, registered next to ``avail_q``

``rect_q`` and ``pend_rect_q`` change exactly where ``sbs_left`` and
``pend_total`` are loaded. An admission into a session with no current job
writes ``rect_q``, and any other admission writes ``pend_rect_q``. The
job-end of the current job copies ``pend_rect_q`` into ``rect_q`` when a
pending job exists. An admission in the same cycle as that job-end writes
``rect_q`` directly only when no job is pending, and ``pend_rect_q``
otherwise, exactly as ``sbs_left`` and ``pend_total`` are loaded. The return of a session reset to IDLE clears
``rect_q``. ``sess_rect_q`` and ``avail_q`` are loaded from the same
session state in the same cycle, so the scheduler always sees the RECT of
the job whose SBs it is offered.

``sess_rect_o`` changes only after a cycle in which ``sess_avail_o`` is
0. A job-end is issued only after the job's last SB has left, or through
the flush path while the job is not runnable, and in both cases
``sess_avail`` is already 0. An admission makes a job current only when the
session has none. The engine asserts this (``a_rect_follows_avail``), and
the engine's proof shows that ``rect_q`` changes only while the session is
not runnable and that ``rect_q`` and ``pend_rect_q`` equal the RECT bit held
in the job parameter RAM for the current and the pending job.

The scheduler charges an SB of a RECT job ``BeatsPerSbRect`` (988) beats,
which includes the 44-beat record, and an SB of any other job
``BeatsPerSb`` (968) beats, as shown below. The charge is the same for
8-bit and 10-bit jobs.

.. code-block:: text

   b         = 988 if sess_rect[s] else 968
   charge(n) = b × n + (resident[s] ? 0 : 2016)

The charge is used in three places, which all take b from the same
session state:

#. Eligibility compares the bucket with charge(1). The four possible
   constants (968, 988, 2,984 and 3,004) are selected by ``sess_rect_i``
   and ``resident_i`` before the compare, so the path gains one 4-to-1
   select of constants ahead of the 20-bit compare.
#. The quantum size stage compares the bucket with charge(k) for k = 1 to
   8, from ``load_rect_q``, which the load stage takes from
   ``sess_rect_i`` together with ``resident_i``.
#. The charge at the grant is computed from the same RECT bit, carried
   with the quantum through the size and count stages (``grant_rect_q``).
   The 4-bit count is multiplied by each constant and one product is
   selected, so the path from ``granted_count_q`` to ``bw_delta_q`` gains
   a 2-to-1 select and no multiplier.

A session at BW_DEPTH 3,003 beats with a RECT job and no partition is
therefore never eligible, and one at 3,004 beats is granted one SB. A job
with RECT clear is charged and scheduled as in release 1.0.

12.3.1 Job end, admission and a grant
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A grant is at most ``sess_avail``, which never exceeds the SBs left in the
current job, so a quantum never spans two jobs and every SB of it has the
RECT of its own job. The job-end of the current job is issued inside the
quantum that issues its last SB. The quantum end is reported in the cycle
after the job-end token is accepted, when the session state already holds
the next job, and ``sess_avail`` and ``sess_rect`` follow one cycle later.
The scheduler settles for three cycles after every quantum end before it
probes again, so the next pick reads the next job's count and RECT.

A job admitted while the session has a current job only fills
``pend_rect_q`` and changes neither output. A job admitted into a session
without one makes ``sess_avail`` nonzero and sets ``sess_rect`` in the
same cycle, so no pick can see the count without the RECT. A job that is
killed between the pick and the grant leaves the offer standing, and the
grant is charged with the RECT that the pick read. The quantum then ends
with no SB, and no part of the charge is returned, as for any early end.

The scheduler takes RECT once, at the load stage of a pick, and sizes and
charges the quantum from that copy. Should RECT change between the
eligibility register and the load stage, the size stage covers only the
SBs that the bucket holds at the new charge, so the bucket is never
charged below zero (``a_bw_charge``).

12.4 Integer refinement
-----------------------

Integer refinement gives the 84 rectangles of a RECT job from the sums that
its SAD tree already forms, so the scan, its read order and its cycle count
do not change. Each rectangle is the sum of two squares of the next size
down. A wide rectangle (64×32, 32×16, 16×8) is the sum of two neighbours in
one row of squares, which the tree adds in the stage after those squares
arrive. A tall rectangle (32×64, 16×32, 8×16) adds the square of the lower
row to the square above it, which the tree keeps from the upper row, and it
is ready in the same cycle as the parent square. The sums are given below.

.. list-table::
   :header-rows: 1
   :widths: 14 20 14 18 34

   * - Size
     - Sum of
     - Width
     - Tree stage
     - Valid with
   * - 16×8
     - two 8×8 of a row
     - 17 bits
     - 7
     - every 8×8 row, ``sad16x8_row_o``
   * - 8×16
     - two 8×8 of a column
     - 17 bits
     - 7
     - ``sad16_valid_o``
   * - 32×16
     - two 16×16 of a row
     - 19 bits
     - 8
     - every 16×16 row, ``sad32x16_row_o``
   * - 16×32
     - two 16×16 of a column
     - 19 bits
     - 8
     - ``sad32_valid_o``
   * - 64×32
     - two 32×32 of a row
     - 21 bits
     - 9
     - every 32×32 row, ``sad64x32_row_o``
   * - 32×64
     - two 32×32 of a column
     - 21 bits
     - 9
     - ``sad64_valid_o``

A rectangle sum leaves the tree in the same stage as the square of its own
size class (16×16, 32×32 or 64×64), so it shares that square's tag and needs
no tag register of its own. Its register is loaded only in its valid cycle
and holds for at least one more cycle, because a row of 8×8 sums never
follows another in the next cycle. The select therefore takes the SAD of a
new winner from the tree's register and registers only J, in the same cost
stage that the squares use.

Every rectangle keeps one running best under ``make_key`` (J, then C, then
vy, then vx), and a pass replaces it only with a strictly lower key, as for
the squares. A rectangle is updated in exactly the passes that update its
parent, and it takes the vector, cost, live bit and region code of its
parent's quarter of the array. A sum that mixes vectors is never used. The
rule for each group is given below.

.. list-table::
   :header-rows: 1
   :widths: 12 16 14 22 36

   * - p
     - Size
     - Parent
     - Passes
     - Quarter of the tag
   * - 85 to 86
     - 64×32
     - 64×64
     - A
     - 0, region code always A
   * - 87 to 88
     - 32×64
     - 64×64
     - A
     - 0, region code always A
   * - 89 to 96
     - 32×16
     - 32×32
     - A and its quadrant's B
     - 2 (q mod 2)
   * - 97 to 104
     - 16×32
     - 32×32
     - A and its quadrant's B
     - 2 floor((q mod 4) / 2)
   * - 105 to 136
     - 16×8
     - 16×16
     - A, its quadrant's B, K0 and K1 of its block
     - q mod 4
   * - 137 to 168
     - 8×16
     - 16×16
     - A, its quadrant's B, K0 and K1 of its block
     - floor((q mod 8) / 2)

A 64×32 or 32×64 sum is ignored in quadrant and block passes, and a 32×16 or
16×32 sum in block passes, exactly as their parents ignore them. Because a
rectangle sees the same ordered passes and the same square of vectors as its
parent, the argument of section 11.5.3 holds for it unchanged: the winner of
a pass lies outside every earlier square, and the code of the pass that
found it is the code of the first square that contains it. A rectangle is
valid when its top-left sample lies inside the frame.

The output buffer of the unit holds 169 results. A searched SB of a RECT job
sends all 169 beats in index order, and any other searched SB sends beats 0
to 84 exactly as before. The select and the output buffer ignore
``job.rect`` in every other respect, so a RECT-clear job issues the same
reads, takes the same cycles and sends the same 85 beats as before. No port
of ``mme_intref`` changes, and ``out_part_o`` keeps its type. The internal
ports that change are given below.

.. list-table::
   :header-rows: 1
   :widths: 30 12 22 36

   * - Port
     - Module
     - Type
     - Use
   * - ``sad16x8_valid_o``, ``_row_o``, ``sad16x8_o``
     - tree
     - 4 × 17 bits
     - one 8×8 row of 16×8 sums
   * - ``sad8x16_o``
     - tree
     - 8 × 17 bits
     - valid with ``sad16_valid_o``
   * - ``sad32x16_valid_o``, ``_row_o``, ``sad32x16_o``
     - tree
     - 2 × 19 bits
     - one 16×16 row of 32×16 sums
   * - ``sad16x32_o``
     - tree
     - 4 × 19 bits
     - valid with ``sad32_valid_o``
   * - ``sad64x32_valid_o``, ``_row_o``, ``sad64x32_o``
     - tree
     - 21 bits
     - one 32×32 row of the 64×32 sum
   * - ``sad32x64_o``
     - tree
     - 2 × 21 bits
     - valid with ``sad64_valid_o``
   * - ``results_o``
     - select
     - 169 × ``part_result_t``
     - was 85 wide
   * - ``load_results_i``
     - emit
     - 169 × ``part_result_t``
     - was 85 wide

The added flops are estimated below from the widths above, with a key of 48
bits (J 23, C 9 and the vector 16).

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Register
     - Flops
     - Count
   * - Tree sums and the upper-row copies of the tall sizes
     - about 630
     - stages 7 to 9
   * - J of each new sum in the cost stage of the select
     - 644
     - 28 × 23
   * - Running bests, key, region code and SAD
     - 5,676
     - 64 × 67, 16 × 69, 4 × 71
   * - Output buffer entries
     - 3,948
     - 84 × 47
   * - Total
     - about 10,900
     - unit today 19,852

The compare of a rectangle is the same 48-bit compare and enable as that of
a square, after a registered J, so the rectangles add no logic level to the
paths of the select. Each new tree sum is a single two-input add of at most
21 bits from a register to a register, which is shorter than the three-input
adds of the squares in the same stages.

The scan is unchanged, so ``make test-intref`` must still measure 3,626.0
cycles per SB at full range for a RECT job and for a RECT-clear job. The
output buffer of a RECT SB stays busy for 169 beats, about 170 cycles and
84 more than for a RECT-clear SB,
when fractional search takes a beat a cycle. The next SB reaches its handoff
at least about 1,880 cycles after it is accepted (RANGE_X = RANGE_Y = 0), so
within a job the longer buffer never holds the stage. A token that carries
no beats (a job end, a killed SB or an SB without search) is handed over
as soon as the buffer is empty, so when one follows a RECT SB directly it
leaves integer refinement up to 84 cycles later than after a RECT-clear SB,
and the next token is accepted that much later. At a job end this costs at
most 84 cycles per job.

12.5 Fractional search
----------------------

Fractional search takes no step of its own for a rectangle. The walker, the
block issue, the region reads and the lanes run the 85 squares exactly as in
release 1.0, whatever the RECT flag, and a RECT job adds one short pass for
the children's vectors after the squares' last step. The lanes also keep the
sums of the top and left halves of each neighbour's partition, and a
rectangle select offers every neighbour of a 64×64, 32×32 or 16×16 parent to
the parent's four rectangles. A job with RECT clear never starts the rectangle select, so
its beats, reads and cycles do not change.

12.5.1 Intake and state
~~~~~~~~~~~~~~~~~~~~~~~

A searched SB of a RECT job brings 169 partition beats in index order. The
intake counter grows to 8 bits (``PartIdxRectW``) and stops at 169 or 85 by
the token's RECT flag. Beats 0 to 84 are written to the square state RAM as
today. Beats 85 to 168 go to a rectangle state RAM with the J of their
integer vector, computed by the intake's cost pipeline as for a square. A
beat with VALID clear is kept as it arrives and is never updated, as for a
square, and the result writer writes its entry as zeros.

The rectangle state RAM of each bank holds one word per parent p = 0 to 20,
and each word holds four entries of the square entry's format (79 bits),
one for each half of the parent. Each half is held in its own
``mme_ram_1r1w`` of 21 words of 79 bits behind a registered write port, so
intake writes one half RAM, the rectangle select writes all four, and no
write enable drives a write mask. The mapping of a
rectangle to its parent and half is given below, with q = p minus the
group's first number.

.. list-table::
   :header-rows: 1
   :widths: 16 16 36 32

   * - p
     - Size
     - Parent
     - Half
   * - 85 to 86
     - 64×32
     - 0
     - top for q = 0, bottom for q = 1
   * - 87 to 88
     - 32×64
     - 0
     - left for q = 0, right for q = 1
   * - 89 to 96
     - 32×16
     - 1 + 2 ⌊q / 4⌋ + (q mod 2)
     - top or bottom by ⌊q / 2⌋ mod 2
   * - 97 to 104
     - 16×32
     - 1 + 2 ⌊q / 4⌋ + ⌊(q mod 4) / 2⌋
     - left or right by q mod 2
   * - 105 to 136
     - 16×8
     - 5 + 4 ⌊q / 8⌋ + (q mod 4)
     - top or bottom by ⌊q / 4⌋ mod 2
   * - 137 to 168
     - 8×16
     - 5 + 4 ⌊q / 8⌋ + ⌊(q mod 8) / 2⌋
     - left or right by q mod 2

The square state RAM keeps its 128 words of 79 bits, so each bank adds
21 × 316 = 6,636 bits, held in flops because each half RAM is below the
macro threshold of 4,096 bits. A single RAM with a write mask was tried
first and missed the period by 1,565 ps in ``make synth UNIT=frac``,
because a granule enable drove 79 mask pins of the register-file macros.

12.5.2 Half sums
~~~~~~~~~~~~~~~~

The block context gains two bits, ``bottom`` and ``right``, which give the
half of its partition that the block lies in. They are taken from the
block's raster index within its own partition, which has 8, 4 or 2 blocks a
row: bits 5 and 2 for a 64×64, bits 3 and 1 for a 32×32, and bits 1 and 0
for a 16×16. Beside the partition share of each neighbour, each lane keeps
a top share and a left share, which add the block SAD only for a block with
``bottom`` or ``right`` clear. The lane that finishes the partition adds the
other lane's top and left shares in the same stage as the partition sum, and
the final beat carries the partition SAD S, the top sum T and the left sum
L. The rectangle select forms the bottom sum S − T and the right sum S − L.
The added accumulators are 2 lanes × 8 neighbours × 2 halves × 22 bits =
704 flops, with 88 more for the share and final registers.

12.5.3 Rectangle select
~~~~~~~~~~~~~~~~~~~~~~~

The parent's final beats leave a lane as eight consecutive neighbours, as
for the square select. The block issue sends every block of a valid
partition, also a block with no sample in the frame, whose SAD is masked to
0. It never interleaves the blocks of two partitions and issues at most one
block every four cycles. The final beats of two parents are therefore at
least 16 cycles apart, because a parent has at least four blocks, so one
rectangle select serves both lanes. Assertions check that a parent's eight
beats arrive in one burst and that the two lanes never present a parent in
the same cycle. It takes
the beats of partitions 0 to 20 from the lane that presents them, and only
for a RECT job. Its pipeline has the depth of the square select, so the
rectangle word of a parent is written in the cycle of the parent's own
update. The stages are given below.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - Neighbour vector from the parent's best and the step, SAD sums
       registered
   * - 2
     - Range check, bottom and right sums, cost table lookup, and the read
       of the parent's rectangle word for the first neighbour
   * - 3
     - J of the four halves with the shared term (λ × C(v)) >> 8, and the
       word registered, so the compare does not start from the RAM output
   * - 4
     - Four compares of J, then C, then vy, then vx, each against the
       running best of its rectangle, which is the word read for the first
       neighbour
   * - 5
     - Write of the word after the eighth neighbour

A candidate takes part only when it is within the range, and a rectangle
with VALID clear keeps its entry. A rectangle whose best becomes a parent's
neighbour takes the parent's region code, which names the region that the
parent's step read. Otherwise it keeps the code of its integer result. The
next read of the same word comes only after the walker has read the parent
again and its blocks have gone through the lanes, far more than the two
cycles that the write needs. An assertion checks that no read meets a write
of the same word in flight. The select adds about 1,250 flops, of which 608
hold the four candidates and the four running bests.

12.5.4 Output
~~~~~~~~~~~~~

The drain reads 169 entries with RECT set and 85 with RECT clear. Entries 0
to 84 come from the square state RAM and 85 to 168 from the rectangle word
of the mapping above, selected by the half one cycle after the read. The
drain of one bank and the intake of the next token overlap the search of the
other bank, and together take about 340 cycles, so the 84 added beats each
way never hold the search in the steady state.

12.5.5 Cycle budget
~~~~~~~~~~~~~~~~~~~

The cycles per SB at full range are counted in region reads, which bind the
stage, and are given below. Items 1 and 2 add no read, and the children's
pass adds the reads of the next section.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Full steps
     - QUARTER_STOP
     - Basis
   * - Region reads per SB, RECT clear
     - 3,072
     - 2,048
     - 256 blocks × 4 reads per step
   * - Region reads per SB, RECT set, at most
     - 3,456
     - 2,432
     - 384 more for the children's pass
   * - Measured per SB in release 1.0
     - 3,112
     - 2,088
     - ``make test-frac``
   * - Intake and drain of 169 beats
     - hidden
     - hidden
     - about 340 cycles beside the other bank's search
   * - Limit, integer refinement per SB
     - 3,626.0
     - 3,626.0
     - ``make test-intref``

12.5.6 Children's pass
~~~~~~~~~~~~~~~~~~~~~~

A RECT job adds a pass after the squares' last step, which offers each
64×32, 32×64, 32×16 and 16×32 rectangle the final vector of each of its two
children. The walker counts the 40 pairs (rectangle 85 + n / 2, child
n mod 2) as a fourth step, reads the child's final entry from the square
state RAM once the child's last update is written, and pushes a work item
when the child is valid and its code is A, or B for a 32×16 or 16×32. The
item carries the child's entry and names the other child, whose blocks are
evaluated at the child's vector, with the window placed at the vector's own
integer position. The other child is a 32×32 for the two largest sizes and a
16×16 otherwise, and no window is clamped along a row, because the vector
lies within 4 7/8 pel of the center of its code.

The block issue takes the other child one row of blocks at a time. A row
takes the four region reads and two source reads of a square block, and the
assembly registers hold 40 columns and 32 source columns for it. One cycle
after the last read both lanes take the row, lane 0 the left half and lane 1
the right half, which is two blocks each for a 32×32 and one block each for
a 16×16. A lane sends one request a block, at offset 0 or 8 in its
24-column window, and its ring entry holds the source of its two blocks. A
row waits until the lane of the last square block has sent all eight
neighbours, which costs at most four cycles once a search.

Both lanes add their blocks to accumulator entry 0. They finish a row in
the same cycle, so lane 1 adds lane 0's share in the final stage and sends
one final beat for the pair. The rectangle select takes that beat as one
candidate for one rectangle: the child's vector, with the child's final SAD
added to the other child's, and the child's code. It reads, compares and
writes the rectangle's word in the stages of the neighbour beats, and the
other three entries of the word are written back unchanged. A pair's beat
follows the previous one by at least eight cycles, so a word is never read
before the write of the pair before it.

The pass adds the following state.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - State
     - Bits
     - Note
   * - Region assembly, 16 × 40 samples
     - 3,840
     - was 16 × 16
   * - Coarse column select, 4 × 48 samples
     - 960
     - was 4 × 24
   * - Source select and assembly, 4 × 32 and 8 × 32 samples
     - 3,840
     - was 4 × 8 and 8 × 8
   * - Lane windows, 2 × 16 × 24 samples
     - 2,560
     - was 2 × 16 × 16
   * - Ring sources, 2 lanes × 4 entries × 8 × 16 samples
     - 5,120
     - was 8 × 8
   * - Block context, walker and select fields
     - about 150
     - pair, rectangle, row and lane fields

12.5.7 Cycle budget of the pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every row costs four region reads. The worst case, with every child valid
and of a qualifying code, is given below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Rectangles
     - Pairs
     - Rows per pair
     - Region reads
   * - 64×32 and 32×64
     - 8
     - 4
     - 128
   * - 32×16 and 16×32
     - 32
     - 2
     - 256
   * - Total
     - 40
     -
     - 384

A RECT SB therefore counts 3,072 + 384 = 3,456 region reads at full range
and 2,048 + 384 = 2,432 with QUARTER_STOP, against 3,626.0 cycles for integer
refinement. A row reads the source in two of its four cycles, as a square
block does, so the pass keeps the source share of today. A band issue that reads each 4-row band of the other child only
once would need 272 reads, but it would also need a 16-row band ring and a
second transfer per row, so it is not built.

12.6 Result writer
------------------

The result writer takes the RECT flag from the job parameters of each SB
token and sizes the record from it. A searched SB of a RECT job brings 169
partition results in index order and is written as a 44-beat record at
``RECORD_ADDR + 1,408 × sb_index``. A job with RECT clear takes the path of
release 1.0 with 85 results and 24 beats, and its records, bursts and cycles
do not change.

12.6.1 Record assembly
~~~~~~~~~~~~~~~~~~~~~~

The token stage packs four 64-bit entries into each 256-bit beat, as it does
today. Entry p goes to lane p mod 4 of record beat 1 + floor(p / 4). The
first three lanes of a beat wait in flops, and the beat is written to the
record buffer with its fourth entry or with the last entry of the SB. Lanes
above the last entry are written as 0. The layout that follows is given
below.

.. list-table::
   :header-rows: 1
   :widths: 14 20 22 44

   * - Beat
     - RECT clear
     - RECT set
     - Source
   * - 0
     - Header
     - Header
     - Slot registers (SB_X, SB_Y, TAG)
   * - 1 to 21
     - Entries 0 to 83
     - Entries 0 to 83
     - Buffer
   * - 22
     - Entry 84, lanes 1 to 3 zero
     - Entries 84 to 87
     - Buffer
   * - 23
     - Zero
     - Entries 88 to 91
     - Constant 0 with RECT clear, buffer with RECT set
   * - 24 to 42
     - None
     - Entries 92 to 167
     - Buffer
   * - 43
     - None
     - Entry 168, lanes 1 to 3 zero
     - Buffer

Lanes 1 to 3 of beat 43 are bytes 1,384 to 1,407, which are 0. The last
entry is index 84 with RECT clear and 168 with RECT set, so the part index
grows from 7 to 8 bits (``PartIdxRectW``). The record offset is formed in
the token stage as ``(sb_index × 3) << 8`` with RECT clear and
``(sb_index × 11) << 7`` with RECT set. The product takes 16 bits, and the
offset 23 bits. The two shifted terms or three shifted terms are added in
the cycle the token is accepted and registered, as today.

12.6.2 Record buffer
~~~~~~~~~~~~~~~~~~~~

The buffer keeps its two record slots in one ``mme_ram_1r1w``. A slot is
addressed ``{slot, beat}`` with a 6-bit beat, so the buffer grows from 64 to
128 words of 256 bits (16 to 32 Kbit). Beats 1 to 43 of each slot are used.
Each slot also keeps its RECT flag beside its address, header, session and
job sequence number. Filling and sending overlap across the two slots as
before.

12.6.3 Burst split
~~~~~~~~~~~~~~~~~~

The burst generator loads 24 or 44 beats from the slot's RECT flag and cuts
them as today. Every burst is at most 16 beats long and stops at a 4 KiB
boundary. A 44-beat record therefore takes three bursts (16, 16 and 12) when
no boundary falls inside it and four when one does, and at most one boundary
can, because the record is shorter than a page. A 24-beat record takes two
or three. Each burst in the burst FIFO carries its first beat (6 bits),
its length and the RECT flag, and the beat stage reads the buffer for beats 1
to 22 with RECT clear and 1 to 43 with RECT set. The slot is freed when its
last beat (23 or 43) is issued.

A record's tracker counts its bursts that wait for a write response. Four
bursts can be open at once, so the count grows from 2 to 3 bits. The record
is complete when its last burst has been issued and the response of its last
open burst arrives.

12.6.4 Counts and faults
~~~~~~~~~~~~~~~~~~~~~~~~

RECORDS counts a record when the last partition result of its SB is taken
and the SB has not been killed, whatever its size. The first error response
of any burst of a record, WRITE_ERROR or WINDOW_FAULT, becomes the job's code
if the job has none yet. The other bursts of that record are still issued
and written, because a burst is never withdrawn once its record is queued.
Only the record whose burst failed can be missing or partly written. A kill
that arrives while an SB's results are being taken drops the record before
any of its bursts is requested, as today. The job-end waits for the
responses of every burst of every record of its session, so a fault on the
second or third burst of a split record still reaches the engine before the
completion is issued.

12.6.5 Added state
~~~~~~~~~~~~~~~~~~

The change adds the following state, beside the buffer growth given above.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - State
     - Bits
     - Note
   * - Part index
     - 1
     - 7 to 8 bits
   * - Record offset
     - 1
     - 22 to 23 bits
   * - Slot RECT flags
     - 2
     - One per slot
   * - Generator beats left and base beat
     - 2
     - 5 to 6 bits each
   * - Burst FIFO entries
     - 8
     - First beat and RECT flag, 4 entries
   * - Tracker open counts
     - 8
     - 2 to 3 bits, 8 trackers


12.7 Budget
-----------

The following table gives the per-SB figures at full range for a RECT job
against a job with RECT clear. Fractional search is counted in region reads,
which bind it.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - RECT clear
     - RECT set
   * - Integer refinement cycles
     - 3,626.0 (``make test-intref``)
     - unchanged, no scan cycle added
   * - Fractional search region reads, full steps and QUARTER_STOP
     - 3,072 and 2,048
     - unchanged by items 1 and 2, and about 384 read cycles more with
       the children's pass of section 12.5.6
   * - Partition beats from refinement to fractional search, and from
       fractional search to the result writer
     - 85
     - 169
   * - Record beats
     - 24
     - 44
   * - Grant charge per SB, read and write beats
     - 968
     - 988
   * - Least BW_DEPTH that lets a session run one SB with a partition
       refill
     - 2,984
     - 3,004

Fractional search must stay below integer refinement's cycles per SB at full
range, with and without QUARTER_STOP, so that integer refinement still sets
the period. The acceptance average, the 40,000-cycle live start bound and
its margin for fault holds then do not move. ``make test-frac`` measures
the stage against ``make test-intref``, and ``make accept`` runs the
acceptance jobs with RECT clear and with RECT set.
