# Moab-ME

Moab-ME is a 32-session VP9 luma motion-estimation engine for the encode tile
of a transcoding ASIC. It searches each 64×64 superblock of a source frame
against a reference frame with a hierarchical integer search over ±64 × ±32
full pel and an eighth-pel refinement with the regular, sharp, smooth and
bilinear filter families, for 8-bit and 10-bit video. For every superblock it
writes the vector and SAD of all 85 square partitions (64×64 down to 8×8).
Sessions share the engine in quanta of up to eight superblocks, with a live
class under a token-bucket cap and a video-on-demand class served by
deficit-weighted round robin. The block has an APB4 slave, one 256-bit AXI4
master and one interrupt line per session, and runs on one clock with a
533 MHz target on ASAP7.

## Block diagram

```
        APB4                                              irq_o[31:0]
          |                                                    ^
    +-----v----+  doorbells, commands  +-----------+  grants   |
    | mme_regs |---------------------->| mme_desc  |<-------+  |
    |          |<-- head, state -------|           |        |  |
    +----------+                       +-----+-----+   +----+--+---+
                                             | tokens  | mme_sched |
                                             v         +-----------+
    +--------------+   +------------+   +------------+   +--------------+
    | mme_refcache |-->| mme_source |-->| mme_coarse |-->| mme_intref   |
    | 4 partitions |   | 4 slots    |   | averaged   |   | +-4 around A |
    | 2 region sets|   | averaging  |   | plane scan |   | and Bq       |
    +------+-------+   +-----+------+   +------------+   +------+-------+
           | regions         | source rows                       |
           v                 v                                   v
    +-----------------------------------+   +------------+
    | mme_frac  <-->  mme_interp (2x)   |-->| mme_result |--> records,
    | half, quarter and eighth steps    |   |            |    completions
    +-----------------------------------+   +------------+

    Every unit reads and writes memory through mme_axi_port
    (window firewall, IDs, error attribution) to the AXI4 master.
```

Tokens flow in order through refcache, source, coarse, intref, frac and
result. doc/architecture.rst describes the units, and doc/interface.rst is the
specification of everything seen at the ports.

## Repository

| Path | Content |
|---|---|
| rtl/ | one folder per unit with its .f file list; rtl/common holds the package and wrappers |
| dv/unit/ | unit testbenches |
| dv/tb/ | top-level testbench, APB tasks, AXI memory model, cover groups and coverage report |
| dv/model/ | Python and NumPy transaction-level reference model |
| dv/tests/ | test case generator (inputs are generated at test time) |
| dv/formal/ | SymbiYosys proofs of the scheduler, the descriptor engine and the result writer |
| dv/mutants/ | the table of deliberate test bugs and the script that runs them |
| doc/ | specification, architecture, design review, verification plan, known issues |
| sw/include/ | C register header |
| syn/ | synthesis and layout configuration |
| lint/ | lint waivers, each with its reason |

## Features

- 32 sessions, each with its own descriptor and completion rings, four
  base/limit memory windows, cost table, class, weight, live cap and
  bandwidth settings, and an interrupt line.
- Hierarchical search: 4×4-averaged coarse scan over ±RANGE_X/4 × ±RANGE_Y/4
  (up to ±64 × ±32 full pel) that also keeps the best offset of each 32×32
  quadrant, left, above and zero predictors, ±4 integer refinement around
  one center for the SB and one more for each quadrant, with all 85
  partitions from one SAD tree, and half, quarter and eighth-pel steps with
  an optional quarter-pel stop.
- Interpolation with the regular, sharp, smooth and bilinear families, all
  eight phases, 8-bit and 10-bit samples, each pass rounded by 7 bits and
  clamped. Each line of 15 samples computes its multiples once and shares
  them among its eight filters, whose taps are recoded into radix-8 digits.
- Averaged-plane writeback, so a source frame can serve as a later
  reference.
- Scheduling in quanta of up to 8 superblocks: live sessions under a
  token-bucket cap, video-on-demand sessions by deficit-weighted round robin,
  bandwidth charged at grant.
- A window firewall on every burst, and errors charged to the session and
  job that caused them. The descriptor engine keeps a killed bit in each of a
  session's job slots until the slot is admitted again, so a late fault of a
  killed job changes nothing, also after RESUME. The AXI port holds one
  pending fault per session and drops the faults of killed jobs by those
  bits, so RREADY and BREADY stay high outside reset. Faults kill per job,
  later jobs complete FLUSHED, flushes are served round robin, and a session
  reset waits for the session's traffic to drain.

## Running

The checks need Verilator 5.052, slang, Yosys with read_slang, Python 3 with
NumPy, and ffmpeg for the acceptance sequences. The CI entry `.ci/run`
installs the distribution packages and then runs the test command:

```
make ci
```

`make ci` runs `make lint` (the Verible format check, then Verilator -Wall and
slang on every unit and on the top), `make test` (every unit testbench, the
fractional search against the interpolator RTL, the model self-test and the
35 short top-level cases, fixed seeds, random initial state, assertions on,
every scheduler grant checked against a reference of the scheduling rules,
each simulator built once with line and cover group coverage and the unit
testbenches with toggle coverage too), `make elab` (Yosys elaboration of each
unit flattened, failing on a latch, a logic loop, or an undriven or multiply
driven net, and the whole design read for latches), `make coverage-report`
(the coverage left by that test run, failing below 90% of the lines or
branches of rtl/ or on a cover bin that is neither hit nor named as a hole in
doc/verification.rst), `make mutants-ci` (every row of the mutant table
against its unit test) and `make formal-ci` (the proofs of `make formal`, side
by side). It prints the time of each stage. Job counts come from `nproc` and
the memory size, so the same command serves two or eight cores.

Single runs:

| Command | Runs | Where |
|---|---|---|
| `make test-<unit>` | one unit testbench, for example `make test-interp` | part of `make ci` |
| `make test-top-<case>` | one top-level case, for example `make test-top-smoke` | short cases in `make ci` |
| `make mutants-ci` | the deliberate test bugs of dv/mutants/table.md | part of `make ci` |
| `make accept` | use case 1: 640×360 sequences, cycles per SB-reference | by hand, about 7 minutes |
| `make fairness` | use case 2: eight weighted VoD sessions and one live session, four cases, every grant checked against the scheduling rules | by hand, about 16 minutes per case |
| `make isolation` | use case 3: a rogue session beside healthy ones, and an abort swept over two SB periods | by hand, about 5 minutes |
| `make quality` | use case 4: mean SAD of the acceptance run's records against the exhaustive search, one line per job | by hand, after `make accept` |
| `make quality-rules` | search quality of the specified rule and four trial block center rules in the model alone, with the excess on uncorrelated partitions | by hand, about 6.5 minutes (4.5 with the exhaustive results kept) |
| `make coverage-report` | line, branch and toggle figures and cover bins of the last `make test` and of any long case run after it | part of `make ci`, about 8 s |
| `make coverage` | `make test`, then `make coverage-report` | by hand |
| `make formal` | SymbiYosys proofs at four sessions: scheduler bounds, VoD bound lemmas at every WEIGHT and grant progress, quantum ends, quantum progress, token order, faults of killed jobs and the flush order lemmas on the descriptor engine, completion issue and progress on the result writer, and two bounded checks | part of `make ci` as `make formal-ci`; fails on an undecided proof |
| `make format`, `make format-check` | verible-verilog-format over every unit, in place or as a check | the check is the first step of `make lint` |
| `make synth UNIT=<unit>`, `make pnr UNIT=<unit>`, `make synth-table`, `make pnr-table` | ASAP7 synthesis and timing, and layout, through the OpenROAD flow; `SESSIONS=<n>` builds a unit at a reduced session count and `MODULE=<module>` one module of a unit alone | by hand |
| `make synth` | the whole mme_top timed at the slow corner from the units' netlists, after `make synth UNIT=<unit>` of every unit | by hand |
| `make gl` | the smoke case with each unit's synthesized netlist in place of its RTL in turn (`make gl-top`) and the reset-from-X check of each netlist in Icarus (`make gl-reset`, dv/gl/tb_gl_reset.sv) | by hand, after `make synth UNIT=<unit>` |

## Measured results

The following figures were measured on this design unless the row says
otherwise. doc/known_issues.rst lists every target that is missed or not yet
measured, with the checks that are not finished.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cycles per SB-reference, use case 1 | at most 4,387 | 3,262.6 | `make accept` |
| Records equal to the reference model, use case 1 | all | all 480 SB records | `make accept` |
| Read beats per SB, use case 1 | none | 713.9 | `make accept` |
| Search quality, use case 4, testsrc2 jobs | within 4% | 6.04%, 6.35%, 3.71%, 8.43% (three miss) | `make quality` |
| Search quality, use case 4, mandelbrot jobs | within 4% | 0.28%, 0.69%, 0.93%, 0.54% | `make quality` |
| Fair sharing: VoD shares, weights 1, 1, 2, 2, 4, 4, 8, 8, three load cases | within 3% of the weighted share | within 0.3% of the weighted share above the live cap, within 1.5% of it below | `make fairness` |
| Fair sharing: grants against the scheduling rules | none | none in 2,097 grants of the four cases | `make fairness` |
| Fair sharing: live session above its cap, full range and short jobs | up to its cap | 504 of 2,000 SB searches (cap 508) | `make fairness` |
| Fair sharing: live session below its cap | all of its demand | 344 of 344 | `make fairness` |
| Live start after a doorbell, under the condition of the bound | at most 40,000 cycles | 34,521 cycles | `make fairness` |
| Partition refills, full range (estimate from re-fetched window beats) | none | 789, 306.9 fill beats per SB | `make fairness` |
| Isolation: other sessions' records, throughput | identical, within 5% | byte-identical, 1.00% slower | `make isolation` |
| Live start behind the slowest allowed neighbour | at most 40,000 cycles | 31,602 cycles | `make fairness` |
| Line and branch coverage of rtl/ | 90% | 98.7%, 99.1% | `make coverage-report` |
| Cover group bins, testbench and bound | all | 387 of 543, the others named as holes in doc/verification.rst | `make coverage-report` |
| Mutants | all killed but two waived and the equivalent | 30 of 33 killed, rows 4 and 12 waived, row 10 equivalent | `make mutants-ci` |
| Search quality in the model, two block centers at ±1 (trial rule, not in the RTL) | within 4% | 3.52%, 3.84%, 2.21%, 3.35% testsrc2; 0.18%, 0.57%, 0.58%, 0.44% mandelbrot | `make quality-rules` |
| Proofs at four sessions | all proved | every task passes | `make formal` |
| `.ci/run` wall time | 20 min on 8 cores, 60 min on 2 | 25 min 14 s with `taskset -c 2-7` (six cores) and 43 min 48 s with `taskset -c 0,1`, the two run side by side beside a layout run, peak 4.6 GB | `.ci/run` |

The following table gives the synthesis of each unit at the slow corner of
ASAP7, against the 1,876 ps period of 533 MHz, before placement.

| Unit | Worst setup slack, WC | Cells | Flops | Macros | Make target |
|---|---|---|---|---|---|
| mme_sched | +635.4 ps | 57,900 | 5,344 | 0 | `make synth UNIT=sched` |
| mme_desc | +194.3 ps | 53,081 | 5,473 | 8 | `make synth UNIT=desc` |
| mme_axi_port | +410.1 ps | 83,542 | 6,813 | 0 | `make synth UNIT=axi_port` |
| mme_result | +627.7 ps | 19,257 | 3,407 | 4 | `make synth UNIT=result` |
| mme_regs | +218.9 ps | 84,877 | 13,350 | 4 | `make synth UNIT=regs` |
| mme_refcache | +367.9 ps | 262,120 | 15,543 | 96 | `make synth UNIT=refcache` |
| mme_intref | +622.5 ps | 161,869 | 17,602 | 0 | `make synth UNIT=intref` |
| mme_coarse | +367.6 ps | 174,185 | 22,526 | 13 | `make synth UNIT=coarse` |
| mme_frac | +421.0 ps | 155,610 | 29,399 | 4 | `make synth UNIT=frac` |
| mme_source | +491.1 ps | 145,460 | 16,747 | 99 | `make synth UNIT=source` |
| mme_interp | +488.3 ps | 719,922 | 31,576 | 0 | `make synth UNIT=interp` |

Every unit meets the clock before placement. The figures are taken without
the flow's buffering, so every write enable, address and data of a
register-file macro comes straight from a register of the unit. The rows of
mme_axi_port, mme_coarse and mme_frac were measured before the AXI port's
fault changes and the split of coarse and fractional search into more
modules, which left their logic unchanged. Synthesis of the whole mme_top
was started once and stopped after 36 minutes, at 5.1 GB, when the free
memory of the shared machine fell under 3 GB, so no path between units has
been timed.

The following table gives each routed layout against the 1,876 ps period at
both corners of ASAP7. Port delays are given from the clock pin of one of
the build's registers, so they start at the built tree's insertion delay at
each corner. `SESSIONS=4` builds a unit with 4 sessions instead of 32.

| Build | Standard cells | Cell area | Utilization | Setup WC | Setup BC | Hold WC | Hold BC | Router violations | Unrouted nets | Make target |
|---|---|---|---|---|---|---|---|---|---|---|
| mme_sched at 4 sessions, before the cap bucket fixes | 7,438 | 1,002.3 um2 | 27.1% | +1,050.2 ps | +1,246.7 ps | +33.4 ps | +36.0 ps | 0 | 0 | `make pnr UNIT=sched SESSIONS=4` |
| mme_desc at 4 sessions, pins on adjacent tracks | 15,253 | 1,883.4 um2 | 42.5% | +915.9 ps | +1,170.3 ps | +38.7 ps | +44.8 ps | 2 | 0 | `make pnr UNIT=desc SESSIONS=4` |

Only mme_sched at 4 sessions is clean. The two violations of mme_desc at 4
sessions are M5 spacing at the die edge between clk_i and the pins on the
tracks beside it, and reduced builds now take the flow's default pin
spacing, whose run has not finished. Both layouts of mme_result at 32
sessions were stopped in detailed routing by the out-of-memory killer of the
shared machine, at 8.5 and 9.3 GB of the router, after its clock tree and
global route had met setup and hold. The other units have not been laid out
(doc/known_issues.rst).

`make gl` runs the top-level smoke case with the synthesized netlists of
mme_result and mme_desc in place of their RTL, and `make gl-reset` runs
dv/gl/tb_gl_reset.sv in Icarus on the netlists of mme_result, mme_sched and
mme_desc from X, checking that every valid, ready and interrupt output is
known after reset. Both pass.
