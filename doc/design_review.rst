.. ============================================================================
.. design_review.rst : architecture review findings and their fixes
.. ============================================================================

=====================
Moab-ME Design Review
=====================

1 Findings
==========

The architecture was reviewed against the requirements before design work.
Each finding was worked through as a concrete case on shared state, full
queues, errors or resets in mid-operation, or as a recomputed budget, and the
architecture was then fixed. Rows 12 to 15 come from a second pass over the
fixed architecture, and rows 16 to 19 from grant-by-grant checking of the
scheduler and review of the fault path in later work, and rows 20 to 24
from a later review of the kill state, the flush path and the checks of the
testbench. Rows 25 and 26 come from the search quality target and the
timing of the whole top, and rows 27 and 28 from top-level cases that place
a fault and a racing event at exact cycles. Rows 29 to 35 come from a review
of the fault order of the descriptor engine (``architecture.rst`` section 8)
before its RTL was written. Row 41 comes from a trace of a top-level
case with kills. The fixes are part of ``interface.rst`` and
``architecture.rst``.

The table below gives each failing case, its severity, the fix and the test
or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - Session A has SBs 55 to 59 of job k in flight and job k + 1
       admitted. A read of job k + 1 takes SLVERR or fails the window
       check. Killing by session drops job k's last records and gives job k
       the wrong code.
     - High
     - Tokens and outstanding bursts carry a per-session job sequence
       number. A fault kills its job and later ones only. Earlier jobs drain
       and complete normally, and later admitted jobs complete with FLUSHED.
     - Top-level test fault_on_next_job (passes)
   * - 2
     - Job 8 fails validation while job 7's SBs are in the pipeline, or a
       session is aborted between quanta with no token in flight. No token
       carries the job to the result writer, so its completion is written
       out of order or never.
     - High
     - Every job ends with a job-end token behind its last SB token, or
       alone. Every completion is written from it.
     - Top-level tests bad_desc_after_valid and abort_between_quanta
       (pass)
   * - 3
     - A VoD session granted SBs 16 to 23 halts after SB 17. The next grant
       waits for SB 23 to be accepted, and the engine hangs.
     - High
     - A quantum ends on its last SB, or on halt, abort, reset or job end.
       The deficit is charged for accepted SBs only.
     - Scheduler proof at four sessions with early quantum ends (safety
       task, k-induction at depth 20, proved), and top-level test
       fault_mid_quantum (passes)
   * - 4
     - A session regulated to 0.1 beat per cycle, or limited to 4
       outstanding reads, needs over 9,000 cycles per SB. The in-order
       pipeline waits behind it, other sessions slow to its rate, and a live
       doorbell waits about 70,000 cycles.
     - High
     - Bandwidth is charged at grant for the quantum's worst-case beats and
       granted reads are never throttled. The outstanding-read limit has a
       programmable minimum that sustains full rate at 400 cycles latency.
     - Top-level test slow_neighbour (passes)
   * - 5
     - A live cap counted in SBs per cycle gives 18% of SB searches when the
       other jobs are fast (±8 range, quarter stop) and 34% when they are
       slow, against a 25% cap counted in searches.
     - High
     - The live bucket gains CAP/256 for every SB search of any session.
       Live sessions are granted without a token only when no VoD session is
       eligible.
     - Top-level tests fair_share_full_range and fair_share_short_jobs
       (written, not yet run on the design); scheduler unit test (passes)
   * - 6
     - The block is reset alone while a 24-beat write has sent 10 beats and a
       read has returned 6 of 16. Stale beats meet a cleared ID map, and later
       write bursts stay 14 beats out of step, writing across sessions.
     - High
     - ``rst_ni`` is also the AXI interface reset. A reset of the block alone
       is preceded by QUIESCE and waits for STATUS.IDLE.
     - Top-level tests reset_quiesce_traffic, reset_with_memory_traffic and
       apb_first_cycle_after_reset (pass)
   * - 7
     - At W = 48 or 64 the SB below is coarse-searched while the SB above is
       still in refinement, so its above predictor is stale and depends on
       other sessions' traffic.
     - Medium
     - Coarse search holds its candidate list whenever the previous SB token
       belongs to the same job, until that SB's predictor is written.
     - Top-level tests narrow_frame_w48 and narrow_frame_w64, alone and
       beside another session (pass)
   * - 8
     - The cost table is rewritten after job k + 1 is rung while job k's
       SBs are in flight, or two stages need two sessions' tables at once,
       so J depends on timing.
     - Medium
     - The cost table is copied into the job at admission and travels with
       the token.
     - Top-level test cost_table_rewrite (passes)
   * - 9
     - On 64×64 or 256×64 frames, with each job searching another reference,
       window strips match on column and band only, so job J + 1 searches
       job J's reference.
     - Medium
     - Strip tags include the job sequence number.
     - Top-level test small_frames_back_to_back (passes), and a directed
       sequence in the reference cache unit test (passes)
   * - 10
     - At 10 bits the new window columns started 16 bytes past a 32-byte
       boundary, so a 64-column fill took 720 beats, not 576, and refills
       after a partition change were not budgeted.
     - Low
     - Strips are 16 columns wide and the window runs from 64 sx − 80 to
       64 sx + 143. The refill is in the traffic budget and in the grant
       charge.
     - Run perf_single_session reports 713.9 read beats per SB (passes);
       the refill count of fair_share_full_range is not implemented
   * - 11
     - The five candidate checks read the partition directly, but edge
       replication was applied only during the region copy.
     - Low
     - Coordinate clamping applies to every partition read.
     - Top-level test edge_vectors with predictors and centers past every
       frame edge (passes)
   * - 12
     - On 64×64 frames job 1 of a session writes the averaged plane of frame
       F and job 2 searches against F. Job 2's averaged reference reads are
       issued while job 1's averaged writes still wait for their responses,
       so its vectors depend on memory timing.
     - High
     - The source unit passes an SB on only after its averaged write has its
       response, and coarse search reads the averaged reference only for
       SBs it has received. A later job of the session sees the written
       plane.
     - Top-level test avg_then_search with random write response latency
       (passes)
   * - 13
     - Two live sessions with priorities 9 and 2 are past their caps and no
       VoD work is pending. Tokenless live grants by priority give every
       quantum to the first session and the second never runs.
     - High
     - Tokenless live grants go in rotation, and only when no live session
       holds a token and no VoD session is eligible.
     - Top-level test live_rotation (passes) and the two-live-session
       case of the scheduler unit test (passes)
   * - 14
     - Job k drains while job k + 1 of the same session is current. Job k's
       last write responses and read data carry an older sequence number and
       are discarded, so job k never completes and its slots stay held.
     - High
     - Responses are discarded only for killed or reset jobs, and every
       response is counted so that slots and outstanding counts are
       released.
     - Top-level test job_overlap_latency with 400-cycle reads and write
       backpressure, and fault_on_next_job (pass)
   * - 15
     - A session is reset while its record write is held by WREADY low. The
       session reads IDLE at once, software reprograms its windows and
       record area, and the old write lands in reused memory.
     - High
     - The session passes through RESETTING and returns to IDLE only when
       none of its tokens and none of its reads or writes remain.
     - Top-level test session_reset_backpressure (passes)
   * - 16
     - After a global or session reset the live cap bucket held one token,
       not 256 × DEPTH. The first 8-SB job of a live session that starts
       after 10 VoD SBs was granted 3 SBs, then 1, then the rest as the
       bucket refilled.
     - Low
     - The bucket is full after reset and after a session clear.
     - Scheduler unit test case live_first_quantum and the grant reference
       of every unit and fair-sharing run (pass)
   * - 17
     - A live token quantum of 2 ends after 0 SBs because its session halts.
       Both tokens were taken at the grant and never returned, so the next
       grant went to a VoD session although the live session still held a
       token by the rules of section 8.3.
     - Medium
     - A token quantum is charged at its end, by the SBs accepted.
     - Scheduler unit test case live_zero_quantum, and the grant reference
       (pass; both fail on the design before the fix)
   * - 18
     - A session is reset while its token quantum of 8 has accepted 3 SBs.
       The clear fills the bucket, and the quantum end that follows two
       cycles later takes 3 SBs from it, so the next live job is granted 5
       SBs instead of 8.
     - Low
     - A session clear between a grant and its end cancels the end's
       charge.
     - Scheduler unit test case live_clear_in_quantum (passes, fails on the
       design before the fix)
   * - 19
     - Job k of a session takes a read fault and is killed while other
       reads or a record write of it are outstanding. The session is
       resumed and job k + 1 is fetched. Job k's late error responses arrive
       with job k + 1's own failing read. The port kept one pending fault
       per session, the oldest job's, so job k + 1's fault was lost and the
       job could complete OK on error beats. Job k's late fault was also
       taken after RESUME as live, which halted the session again and
       flushed job k + 1.
     - High
     - The AXI port follows kills and completions and drops every fault of
       a killed job, except a write fault of a job whose completion has
       been issued, which is the completion write's own fault. A live job's
       fault ranks ahead of a killed job's.
     - Top-level tests fault_after_resume and write_fault_after_resume
       (fail on the design before the fix), and the fault order cases of
       the AXI port unit test (pass)

   * - 20
     - Jobs 12 to 15 of a session are in flight. Job 12 faults, so jobs 12
       to 15 are killed, and a read of job 14 is held by the slave. After
       RESUME job 16 runs and job 17 faults, and that kill replaced the AXI
       port's one kill range per session, while the descriptor engine had
       cleared its own at RESUME. Job 14's held read then returned SLVERR
       before its completion was issued, a new kill started at job 14, and
       the healthy job 16 completed FLUSHED. The same happened to a transfer
       still outstanding after 64 later jobs.
     - High
     - The descriptor engine keeps a killed bit and a job-end code in each
       job slot until the slot is admitted again, and the AXI port reads
       these bits and keeps no range. A write fault of the job whose
       completion was issued last is marked as a completion fault. A
       session's descriptor fetch waits while the port holds a fault of it.
       Every transfer must be answered before 256 later jobs of its session
       are admitted (``interface.rst`` section 7.5).
     - Top-level tests late_fault_killed_job and late_fault_two_resumes
       (fail on the design before the fix), the late-fault and reset cases
       of the descriptor engine and AXI port unit tests, and
       ``formal-desc-killed``
   * - 21
     - Sessions 9 to 12 each have two killed jobs whose job-ends wait on
       the flush path. Flushes were served lowest session first, in the
       order 9, 9, 10, 12, so a run of kills in low sessions could hold
       back a high session's reset without a bound.
     - Medium
     - Flushes are served round robin from the session after the last one
       served.
     - Flush order case of the descriptor engine unit test (fails on the
       design before the fix), ``a_flush_round_robin`` and
       ``a_flush_wait``, and ``formal-desc-flush``
   * - 22
     - A session is aborted, reset or takes a read fault while its granted
       quantum's first SB waits at the descriptor engine's output, because
       the slave holds the session's reads. The quantum stayed open until
       the pipeline took the killed SB and then ended with 1 SB counted,
       so the session was charged for a search it never made and no other
       grant was made meanwhile.
     - Medium
     - An SB that waits at the engine's output when its job is killed ends
       the quantum at once and is not counted. It still leaves through the
       output, so the next grant waits until the pipeline takes it.
     - Top-level tests open_quantum_kill (fails on the design before the
       fix) and open_quantum_kill_busy, and the quantum-end case of the
       descriptor engine unit test
   * - 23
     - The firewall refuses the record write of an SB whose record area
       lies outside the session's windows, so nothing is written. The tie
       cover group took only the poison pattern as unwritten, counted the
       zeros of the unloaded area as a differing record, and had already
       sampled that SB's ties.
     - Low
     - ``cg_tie`` reads each record area when its token enters the result
       writer and compares beat by beat at the end of the run. A beat that
       differs and was written fails the case, and ties are sampled only
       for SBs whose whole record matches.
     - Every top-level case, and ``make isolation`` (185 SBs, none
       differing)
   * - 24
     - A record write takes DECERR on one middle beat. Section 5.5 allows
       that record to be partly written, but the model check range-checked
       it as a whole record and failed a correct design.
     - Low
     - The testbench lists every write beat that took an error response,
       and the check exempts exactly the record that holds such a beat, of
       a job that completes with WINDOW_FAULT or WRITE_ERROR.
     - Top-level test write_fault_mid_record, the record check cases of
       the model self-test
   * - 25
     - Three testsrc2 jobs of use case 4 stay 6.0% to 8.4% above the
       exhaustive search, because their 16×16 and 8×8 partitions whose best
       vector lies more than 4 samples from A and from Bq are never
       evaluated.
     - High
     - The specified search adds two centers per 16×16 block, the two best
       offsets of the block's own coarse sum, each searched at ±1 for the
       block's 16×16 and 8×8 partitions (``interface.rst`` sections 6.3 and
       6.6, ``architecture.rst`` section 11.5). The block regions are
       copied into RAMs of their own while the ±4 scans run.
     - ``make quality`` and ``make accept``, the block checks of
       ``make test-coarse``, ``test-refcache``, ``test-intref`` and
       ``test-frac``, the cases of ``verification.rst`` section 5.8
   * - 26
     - An ABORT or a fault in the cycle of the oldest job's completion must
       see that completion (R7), and the descriptor engine computed its kill
       after the result writer's combinational kill-to-completion path, so
       the whole top missed the clock by 324 ps, and the fault lookup of
       ``mme_desc`` alone missed by 119 ps.
     - Medium
     - The engine computes each kill with and without a completion of the
       session's oldest job and selects by the completion notice just
       before its registers. Faults pass through a register of the engine,
       except a completion write fault that finds it empty, and the fetch
       hold covers the registered fault.
     - ``make test-desc`` (completion beside a kill), the desc proofs,
       ``make synth UNIT=desc`` and ``make synth``
   * - 27
     - A completion write of job k takes SLVERR while job k + 1 is ready to
       complete. The kill that flushes job k + 1 reaches the result writer
       late when the AXI port drains another session's fault first, a
       command is given or the engine's fault register is busy, and job
       k + 1 completes OK after the session has halted.
     - High
     - The result writer holds a job-end that no kill has reached while the
       port or the engine's fault register may hold a fault of its session,
       and releases it once the fault has left the register, with or
       without a kill.
     - ``make test-result`` (kill delayed after a completion write error),
       the result writer proofs, ``make
       test-top-completion_write_fault_race``
   * - 28
     - An ABORT and a record write fault of the same job meet in the
       descriptor engine one cycle apart. The ABORT is taken first, then the
       fault kills the job again, so job k completes WRITE_ERROR, job k + 1
       ABORTED and ERROR reads ABORTED, against rule R8.
     - Medium
     - Commands are registered in the engine. A fault in the fault register
       or taken into it in the command's arrival cycle meets the command,
       and the order is settled at flops: the fault goes first unless its
       job is younger than the ABORT's first job, and RESET always goes
       first.
     - ``make test-desc`` (ABORT meets a fault), the desc proofs, ``make
       test-top-abort_fault_same_job``
   * - 29
     - An ABORT of a RUNNING session waits for a read fault of its oldest
       job held in the AXI port, and a RESUME of the session is written four
       cycles later. The RESUME pushes the ABORT into effect, so the oldest
       job completes ABORTED and the fault is dropped, against R8. With a
       waiting RESUME and a later ABORT, the fault halts the RUNNING session
       again and ERROR reads WRITE_ERROR instead of ABORTED.
     - High
     - A command of a session with waiting commands joins a per-session
       queue behind them (``park_count_q``, ``park_resume_q``), which
       collapses repeated kinds and ABORT, RESUME, ABORT, so it holds at
       most three. RESET empties the queue and never waits.
     - ``make test-desc`` (ABORT waiting for the port's faults: RESUME
       behind a waiting ABORT, ABORT behind a waiting RESUME, RESET)
   * - 30
     - An ABORT written to a HALTED session, whose jobs admitted before the
       halt still run, waits for a read fault of one of them and drops it,
       so that job completes OK after its read failed.
     - High
     - Only a command that acts waits: an ABORT of a RUNNING session or a
       RESUME of a HALTED one. Faults are dropped only beside a waiting
       ABORT, which leaves the queue when the session leaves RUNNING. The
       design had these conditions, and the text now states them.
     - ``make test-desc`` (ABORT in HALTED beside a fault at the port)
   * - 31
     - While an ABORT waits, a fault of a younger job is dropped. The port
       then empties, the result writer's hold of the oldest job's job-end
       ends, and that completion is issued OK before the put-back ABORT
       takes effect, which then gives the dropped fault's job ABORTED.
     - Medium
     - The ABORT takes effect in the cycle in which the last fault of its
       session is taken from the fault register without a kill, so its
       kill reaches the result writer when the hold can end at the
       earliest. The first job then stays the one of the ABORT's write,
       except for the race of R7, and R8 no longer needs an exception.
     - ``make test-desc`` (the ABORT's kill in the cycle after the last
       fault), ``make test-result`` (held job-ends)
   * - 32
     - A descriptor fetch in flight when an ABORT begins to wait returns an
       error and halts the session, or is admitted during the wait.
     - None
     - No change. Every command of a session in the command register
       discards the session's fetch in flight, so the fetch is discarded in
       the cycle the ABORT begins to wait and neither halts the session nor
       is admitted. No new fetch starts while a command waits. Section 8.2
       now states it.
     - ``make test-desc`` (abort while the fetch is in flight)
   * - 33
     - A record write fault of job k + 1 is taken before a read fault of job
       k. ERROR reads WRITE_ERROR, but after the re-coding no completion
       carries it, against the completion sequence of section 9.3.
     - Medium
     - ERROR keeps the first code (R9, R18), and section 9.3 now gives the
       completion sequence with one fault code or ABORTED, that of the
       oldest job a fault or the ABORT reached, and says when ERROR differs
       from it.
     - ``make test-desc`` (faults of two jobs out of job order)
   * - 34
     - A fault raised one cycle before a waiting ABORT is put back reaches
       the port's pending report only after the ABORT has taken effect, so
       it is not ordered against the ABORT as R8 promised for faults taken
       while it waits.
     - Low
     - R8 and R18 now order a fault raised at or after the command's write
       only when the command still waits two cycles after the fault is
       raised.
     - None, a wording fix
   * - 35
     - A waiting command is put back into the command register while a
       command of another session is held there by a fault that met it.
     - Low
     - No change in the design: a command is put back only when the
       register is free or its command takes effect in that cycle, and no
       command arrives. Section 8.2 now says so, and an assertion checks
       it.
     - ``make test-desc`` (assertion ``a_inject_free``)
   * - 36
     - The last job of a session takes SLVERR on its completion write while
       the AXI port drains another session's fault first. The session
       passes from RUNNING to IDLE before the engine takes the fault, which
       is then dropped, so STATE reads IDLE, ERROR stays 0 and no interrupt
       is raised, against section 7.5.
     - High
     - A session leaves RUNNING for IDLE only when neither the port nor the
       engine's fault register holds a fault of it (``architecture.rst``
       section 8.5), so the fault halts it with WRITE_ERROR.
     - ``make test-top-late_completion_fault_idle``, ``make test-desc``
   * - 37
     - A record write fault of job k + 1 is taken before the completion
       write fault of job k, or a read fault of job k + 1 before a record
       write fault of job k. Job k + 1 keeps its own code instead of
       FLUSHED, against the job order of section 7.5.
     - High
     - ``mme_pkg::killed_status`` re-codes a job-end that a kill with an
       older first job, or the FLUSHED kill of a completion fault, reaches.
       Every stage, including the token it takes in during the kill's cycle,
       and the engine's job slots apply it, and the result writer holds
       every job-end that is not FLUSHED while a fault of its session may
       still arrive (``architecture.rst`` sections 8.1 and 8.4).
     - ``make test-top-fault_order_two_jobs``, ``make test-desc``,
       ``test-result``, ``test-coarse``, ``test-source``
   * - 38
     - Job k's completion write fault and job k + 2's read fault wait at the
       AXI port when an ABORT arrives whose first job is k + 1. The engine
       orders the ABORT only against the fault in its register, so job k + 1
       completes ABORTED and ERROR reads ABORTED, against rule R8.
     - Medium
     - An ABORT or RESUME waits while the port holds a fault of its session
       (rows 29 to 35), so every fault of the session is ordered against it.
     - ``make test-top-abort_two_faults``, ``make test-desc``
   * - 39
     - A fault of a job admitted before a halt, not killed, meets a RESUME.
       No rule gave the outcome, and the job whose fault halted the session
       kept its own code.
     - Medium
     - Rule R18: the fault goes first, as section 9.2 gives it for a HALTED
       session, then the RESUME takes effect. The job-order re-code of row
       37 flushes the halting job.
     - ``make test-top-resume_beside_fault``
   * - 40
     - Integer refinement decoded the region code of a block-pass or
       quadrant-pass winner from its offsets to the centers (1,512 flops),
       but such a winner never lies in a square scanned before it, so the
       decode always gave the pass's own code, and a mutant that swapped
       the A and B priority survived ``make test-intref``.
     - Low
     - Each pass gives its own code, and the unit testbench decodes every
       winner from its own model and checks it against its pass.
     - ``make test-intref``, ``make synth UNIT=intref MODULE=intref_scan``
   * - 41
     - Sessions 2 to 4 have one SB each between SB a of session 1 and SB e
       of session 0, and they are aborted late in SB a's block copy
       (``refill_wait_behind_aborts`` at the usual read stall). Every stage
       passes the killed tokens on without computing, but they keep their
       source slots until fractional search frees them behind SB a. SB e is
       assigned its partition 3,199 cycles after SB a's window check, enters
       the source unit at 6,827 and passes its window check at 9,724, not
       at about 3,627 as row 3 of section 3 and ``architecture.rst`` section
       11.5.2 assumed. Integer refinement is idle for about 6,100 cycles and
       fractional search for about 6,500, which the other sessions lose once
       per such kill.
     - Low
     - No change to the RTL. ``architecture.rst`` sections 8.1 and 11.5.2
       give the order of killed tokens and the measured times, and
       ``known_issues.rst`` section 3.3 lists the gap.
     - ``make test-top-refill_wait_behind_aborts`` on a copy of the case at
       the usual read stall, with a trace that was not kept

2 Review of the block center rule
=================================

The trial rule of ``architecture.rst`` section 11.2 (two centers per 16×16
block at ±1) was reviewed against the requirements and that section alone,
before any change to the specification or the RTL, so nothing below was
simulated when it was written. The rule has since been built, and
``architecture.rst`` section 11.5.9 gives what was measured on the RTL. The table below gives each
failing case, its severity, the fix to make before the rule is adopted and
the test or run that would cover it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - With the block copy in series the rule costs 3,262.6 + 288 + 832 =
       4,382.6 cycles per SB-reference on the measured period, and 4,459.1
       on the 3,339.1 cycles of integer refinement, which misses 4,387.
     - Medium
     - The overlap of the block copy with the ±4 scans is a requirement of
       the rule, and the estimate is quoted with the copy overlapped only.
     - ``make accept`` with 10-bit, three-reference jobs at 400-cycle
       latency, once the rule is in the RTL
   * - 2
     - The block copy writes the region slot one row a cycle from cycle 720
       to 1,552 while the ±4 scans read four rows of the slot in every cycle.
       With single-port row banks every copy write meets a scan read, so the
       copy stalls and runs in series (row 1).
     - Medium
     - The 32 block regions get RAMs of their own, banked by row and block
       column, so the copy never writes a bank that the scans read.
     - Integer refinement unit test with an assertion that the block scans
       start by cycle 3,339
   * - 3
     - A 10-bit window refill of 2,016 beats at 400-cycle latency can start
       only at the partition release. Released at cycle 1,552 it ends at
       3,968, past a period of about 3,551 to 3,627, so each such SB stalls
       about 400 cycles. Released at 720 today it ends at 3,136.
     - Medium
     - The block copy starts when the token arrives, because the block
       centers are known then, in partition read cycles that the candidate
       checks leave idle, or strips are freed one at a time once no pending
       copy reads them.
     - ``make accept`` and ``make fairness`` refill runs with the rule in
       the RTL
   * - 4
     - A session is aborted at cycle 1,000, after the copy of A and Bq and
       before the end of the block copy. If the abort cancels the copy while
       the release waits for the end of the block copy, the partition is
       never released and the next session given it never gets a fill.
     - Low
     - An abort ends either copy phase at a row boundary and the partition
       is released within a stated bound.
     - Directed top-level test with an abort inside cycles 720 to 1,552,
       and an assertion that every partition taken is released
   * - 5
     - The region cost is given for one slot. Two slots add 43,264 samples
       (84.5 KiB), and the block read returns 416 samples a cycle, wider
       than any read of A or Bq.
     - Low
     - The two-slot total and the read width are given in section 11.4 and
       checked by synthesis.
     - ``make synth UNIT=refcache``
   * - 6
     - The proposed text for coarse search says "with the same tie rule"
       for block offsets without naming it. With equal block sums at (1, −1)
       and (−1, 0), raster order gives (4, −4) and a tie by vector cost
       gives (−4, 0), so a model and an RTL written apart can differ.
     - Low
     - The specification text names the rule (lower dy, then lower dx) and
       gives the averaged planes their own symbols.
     - Directed test with equal block sums at two offsets

3 Review of the block rule design
=================================

Sections 11.2 to 11.5 of ``architecture.rst``, which design the rule with two
centers per 16×16 block at ±1, were reviewed against the requirements and
those sections alone, and nothing was simulated, so each failing case in the
table below is worked from the figures of the plan. The fix column gives the
change made to section 11.5, which was then built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - A kill pulse for the SB in integer refinement comes in cycle 1,574,
       one cycle before the copy engine ends the block copy with
       ``copy_block_done`` at 1,575. Integer refinement learns of the end
       only from that pulse, so in cycle 1,575 its token is killed with its
       copy still counted as running, and ``copy_abort`` rises. Section
       11.5.2 then requires a ``copy_block_done`` within 3 cycles, and a
       second pulse by cycle 1,578 advances the ring's release count again.
       By then ``part_done`` at 1,576 can have given the partition to
       another session, whose pinned strips are then freed to a fill, so
       its SADs are taken on overwritten samples. A kill that is registered
       in cycle 465, when the copy request is accepted, meets the same gap
       from the other side. The plan does not decide whether that token was
       killed before its request. If it was, it releases the partition at
       the handoff, while the engine still makes 1,104 partition reads and
       pulses ``copy_block_done`` into the new owner's ring about 1,107
       cycles later.
     - High
     - Section 11.5.2 gives exactly one ``copy_ab_done`` and one
       ``copy_block_done`` per accepted request, has the engine ignore
       ``copy_abort`` with no request or no read left, and counts a token
       as copied from the acceptance of its request. Its table of kill
       outcomes covers a kill in the cycle of acceptance (partition free
       within 6 cycles) and in the cycle before ``copy_block_done`` (the
       copy ends as scheduled).
     - Directed cases in ``make test-refcache`` and ``make test-intref``
       with the kill placed in every cycle from 3 before to 3 after the
       request's acceptance, ``copy_ab_done`` and ``copy_block_done``, and
       assertions of one pulse of each kind per request (to be written, not
       run)
   * - 2
     - Session A takes a read fault while SB 30 of its job is in the
       candidate checks at cycle 200, before its copy request at about 465.
       The SB is killed without a copy, so it never gets a
       ``copy_block_done``. Section 11.5.2 advances the ring's release count
       only on that pulse, and the reference cache test asserts that strips
       are released at ``copy_block_done`` only, so the 14 strips of SB 30
       stay pinned and at most 2 of the 16 ring slots stay free. If the
       session keeps its partition and is resumed, the first SB of its next
       job needs 9 strips, and its window wait never ends. The same section
       also keeps integer refinement in its drain until
       ``copy_block_done``, which this token never receives.
     - Medium
     - Section 11.5.2 keeps the second release case of today, in which an
       SB token without an accepted request advances the release count at
       its ``part_done``, sent at its handoff, and only a copied token waits
       in its drain for ``copy_block_done``. Section 11.5.7 asserts one release
       per SB token and adds the case ``fault_before_copy_request``.
     - Top-level case with a fault during the candidate checks of one
       session, then RESUME and a full job in the same partition, and a
       reference cache assertion that every admitted SB releases its strips
       exactly once (to be written, not run)
   * - 3
     - Sessions B, C and D have one SB each between SB a8 of session A and
       the first SB of session E, and all three are aborted in cycle 1,570
       of a8. E then follows a8 into integer refinement at about cycle
       3,627 and takes a partition that is freed at about 1,575. Its
       2,016-beat refill at 10 bits and 400 cycles of latency, beside the
       other reads of about 930 beats a period, ends at about 4,700, which
       is the plan's own figure for a shared read channel. E waits about
       1,070 cycles, not the 360 that row 3 of section 11.5.8 gives for an
       idle channel. No check bounds this wait, because the testbench fails
       only a wait without a kill.
     - Low
     - Section 11.5.2 gives the wait after kills at full range as about
       1,070 cycles beside the other reads (360 on an idle channel), longer
       at small ranges, so no fixed figure bounds it. Section 11.5.7 bounds
       it by the refill, failing a wait that ends more than the read
       latency, the 2,016 refill beats, the other beats carried meanwhile
       and 16 cycles after the partition is assigned.
     - Top-level case with three sessions aborted between two full-range
       10-bit sessions at 400 cycles of latency (to be written, not run)
   * - 4
     - An SB of a full-range job has A and all four Bq at the range corner
       (64, 32). The ±4 squares clip to 5 × 5 positions, so the ±4 scans
       take 25 × 16 + 2 × 25 × 8 = 800 cycles from cycle 740 and end at
       1,540, 35 cycles before ``copy_block_done`` at 1,575. The block
       scans wait, and the ``make test-intref`` assertion that
       ``copy_block_done`` comes before the last ±4 scan read of every
       full-range SB fails on a correct design. At range 0 the ±4 scans
       take 32 cycles and the wait is about 800 cycles.
     - Low
     - Section 11.5.3 starts the block scans in the cycle after the later
       of the last ±4 scan read and ``copy_block_done_i``, and gives the
       estimated wait (35 cycles at the corners of the full range, 803 at
       range 0).
       Section 11.5.7 asserts that rule instead and has ``make test-intref``
       count and report the wait.
     - ``make test-intref`` with directed SBs whose A and Bq lie at each
       corner of the full range and at range 0, reporting the wait (to be
       written, not run)

4 Review of the rectangular partitions
======================================

The plan of the rectangular partitions was reviewed against the
requirements before its design, and rows 1 and 2 below come from that
review. The design of ``architecture.rst`` section 12 and the RECT text of
``interface.rst`` were then reviewed, before any RTL of the feature was
written, against the requirements and those documents alone, and rows 3 to
11 come from that review. Every case was worked from the documents, so
nothing below was simulated when it was written. The table below gives
each failing case, its severity, the fix and the test or run that covers
it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - A RECT job at full range evaluates the children's vectors on the
       other child's blocks. Each single-vector block evaluation takes four
       region reads, so 384 evaluations take about 1,536 cycles, not 192.
       Fractional search rises to about 4,650 cycles an SB, the acceptance
       average to about 4,546 (over 4,387) and the live start to about
       47,700 cycles (over 40,000).
     - High
     - The children's vectors are limited to 64×32, 32×64, 32×16 and
       16×32, each 4-row band of the other child is read once, and the pass
       is built only if items 1 and 2 miss the quality target. Fractional
       search must stay below integer refinement's cycles per SB, counted in
       region reads (sections 12.2, 12.5.6 and 12.7).
     - ``make test-frac`` cycles per SB for a RECT job at full range and
       with QUARTER_STOP, below ``make test-intref``'s; ``make accept`` with
       RECT jobs at most 4,387; ``make fairness`` live start with RECT jobs
   * - 2
     - A session with BW_DEPTH = 2,990 runs a RECT job without a resident
       partition. One SB charges 988 + 2,016 = 3,004 beats, which the
       bucket never holds, so the session stays RUNNING and is never
       granted, also mid-frame after another session's load takes its
       partition.
     - High
     - The grant charge counts 44 record beats for a RECT job, and the
       least BW_DEPTH of a session that runs RECT jobs is 3,004 beats
       (``interface.rst`` section 8.5).
     - ``make test-sched`` and the top-level case ``rect_bw_depth`` at
       BW_DEPTH 3,003 (never granted) and 3,004 (granted)
   * - 3
     - An AVG_WRITEBACK job with RECT set and SEARCH_EN clear, BW_DEPTH
       2,990 and no partition is charged 988 + 2,016 = 3,004 and never runs,
       although RECT has no effect without SEARCH_EN.
     - High
     - The engine stores RECT AND SEARCH_EN at admission, and the charge
       is 988 only for a job with both set (``interface.rst`` section 8.5,
       ``architecture.rst`` section 12.3).
     - ``make test-desc`` checks the stored flag of a RECT job without
       SEARCH_EN
   * - 4
     - The specification says minor release 1 and later support RECT, but
       VERSION still reads 0x00010000, so software cannot discover the
       feature on this block.
     - Medium
     - VERSION becomes 0x00010001 in the release that meets the release
       bar with RECT jobs, and ``known_issues.rst`` lists the gap until
       then.
     - The register reset checks of ``make test-regs`` and of the top-level
       cases, with the new value at the release
   * - 5
     - The one rectangle select serves both lanes because the final beats
       of two parents are at least 16 cycles apart. That holds only if the
       walker issues every block of a valid partition and never interleaves
       two partitions. If it skipped out-of-frame blocks, a 136×72 frame at
       SB (2, 1) would give partitions 0, 1 and 5 one block each, and their
       8-beat bursts would overlap in the select.
     - Medium
     - The block issue sends every block of a valid partition, also one
       wholly out of frame, one block every four cycles at most, and never
       interleaves two partitions. Section 12.5.3 states this, and the
       select asserts that a parent's eight beats arrive in one burst and
       that the two lanes never present a parent in the same cycle.
     - ``make test-frac`` and the top-level case ``rect_edges`` with frames
       of 100×40 and 136×80, with the assertion on
   * - 6
     - The half bits of a block are defined by bits of an unnamed block
       number. Read as the block's index in the SB, ``bottom`` is wrong for
       the 32×32 and 16×16 parents, and every 32×16, 16×32, 16×8 and 8×16
       candidate of item 2 would take wrong half sums.
     - Low
     - Section 12.5.2 names the block's raster index within its partition.
     - ``make test-frac`` checks every rectangle against its own model
   * - 7
     - Section 12.4 gave the output buffer's busy time for 84 more beats as
       about 170 cycles. It is about 84 cycles more, 170 in all.
     - Low
     - Text corrected.
     - None needed
   * - 8
     - An admission in the cycle of the current job's job-end wrote
       ``rect_q`` directly even with a job pending, so the pending RECT job
       would be charged 968.
     - Low
     - The admission follows the loads of ``sbs_left`` and ``pend_total``,
       and the engine asserts that ``sess_rect`` is the flag of the job that
       ``sess_avail`` counts.
     - ``make test-desc`` and the assertion in every run
   * - 9
     - The scheduler proofs did not list the RECT input among their
       assumptions, so a harness that tied it to 0 would leave the RECT
       charge unproved.
     - Low
     - ``interface.rst`` section 8.6 lists it, free in any cycle.
     - ``make formal`` with the input free
   * - 10
     - The children's pass makes 192 source reads in about 272 cycles, but
       fractional search may read its source copy at most two cycles in
       four, so the pass takes at least 384 cycles.
     - Low
     - The pass reads one row of the other child's blocks per four region
       reads, two of them with a source read, so the source share is kept
       and the pass takes at most 384 region reads (sections 12.5.6 and
       12.5.7).
     - ``make test-frac`` cycles of a RECT SB against ``make test-intref``
   * - 11
     - The charge at the grant adds one adder (count × 20) to the path from
       the granted count to the bucket, where a table of 18 constants would
       need none.
     - Low
     - The count is multiplied by each constant and one product is
       selected, so the path gains a 2-to-1 select and no adder.
     - ``make synth UNIT=sched``

5 Review of the fetch fault, reset end and TAIL rewind repairs
==============================================================

Sections 6, 8.3, 8.4.1, 8.6 and 9 of ``architecture.rst`` design three
repairs. Jobs admitted before a descriptor fetch fault are granted while the
session is HALTED, STATE, HEAD and the registers' counters change at one
edge when a session reset ends, and a fetch whose index TAIL no longer
covers is discarded. That text and the RTL written for it were reviewed
against ``interface.rst`` sections 4, 7.5, 8, 9 and 10, with the
eligibility and R1 wording that the repairs bring to the specification.
Every case was worked by hand, cycle by cycle where two events meet, and
nothing was simulated. The cases below were worked and held.

* ABORT (ignored in HALTED), RESUME, RESET, ENABLE at 0 and QUIESCE while a
  HALTED session's older job is granted, and a fetch fault beside an ABORT
  that reaches the command register before, in or after the cycle of the
  fetch's failed admission.
* A read or window fault of the older job after the halt, which gives the
  job its own code while STATE and ERROR keep the fetch fault's, a
  completion fault of an earlier job, and a second fetch fault after RESUME.
* The cap and bandwidth charges of grants to a HALTED session, the loss of
  deficit through ``sess_avail``, the scheduler proofs, which take the SB
  count as a free input, the VoD and live start bounds of ``interface.rst``
  section 8.6, and the job-end hold bound of ``architecture.rst`` section
  8.4.1.
* A DOORBELL of T = HEAD with the fetch picked but not started, started in
  the write's ApbEval cycle, issued, in its beats, in its admission cycle
  and in the cycle after, with an OKAY and a failing read, and a DOORBELL
  that moves TAIL forward again before the discarded read returns.
* The end of a session reset beside a DOORBELL, a CMD write, an
  IRQ_PENDING clear and the write response of a completion issued before
  the reset.

The table below gives the one failing case found, its severity, the fix and
the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - Session 0 (VoD) is granted 8 SBs of job 0, which has 20. Live
       session 1 holds a cap token, and its job is admitted while the
       quantum runs. The fetch of session 0's descriptor 1 takes SLVERR
       after SB 2 of the quantum is accepted, and the session halts with
       READ_ERROR. ``interface.rst`` section 8.1 ends a quantum early when
       its session halts, so the next grant goes to session 1 by rule 1. The
       design keeps the quantum (``iss_stop``, ``architecture.rst`` section
       8.6) and issues SBs 3 to 7 first, so session 1 starts up to five SBs later.
       A halt before the quantum's first SB is accepted ends session 0's
       visit with no SB searched under the specification, while the design
       searches all eight.
     - Low
     - ``interface.rst`` section 8.1 says, beside the new eligibility rule,
       that a quantum ends early when its job is killed, its session is
       reset or its job has no SB left, as ``architecture.rst`` section 6
       now does. Ending the quantum at a fetch fault halt instead would
       cost an empty grant and, before the first SB, a VoD visit.
     - ``make test-desc``, a fetch fault with a quantum open at the halt,
       which must issue every SB granted (not run in this review)

6 Status
========

Every test named as passing in section 1 runs in ``make test``, or in
``make fairness`` and ``make isolation`` where the row names a fair-sharing
or isolation case, and passes on the design. The refill count of row 10 is
an estimate from window-fill beats fetched again, because no register
counts refills. The block center rule is now in the specification and the
RTL. The fixes of sections 2 and 3 are built as ``architecture.rst`` section
11.5 gives them, and the tests that their rows name are written and pass,
with the exceptions that section 11.5.9 of that document and
``doc/known_issues.rst`` list.
