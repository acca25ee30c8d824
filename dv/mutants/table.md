<!-- ========================================================================
     table.md : deliberate test bugs for the unit testbenches
     ===================================================================== -->

# Moab-ME Mutant Table

## 1 Purpose

Every row below is a deliberate test bug. It is a one-line change to the RTL
that `dv/mutants/run.sh` applies to a copy of the repository under
`build/mutants/<id>/`, never to the working tree, to show that the named unit
test catches it. No row is ever applied to the shipped design.

## 2 Draw

`dv/mutants/draw.py` draws from the `.sv` files of every unit that has a unit
testbench, with the seed `moab-me-mutants-1`. The following lines are never
drawn:

- comments, blank lines, declarations, typedefs, and port, parameter and
  function argument lists
- `for` headers and generate conditions
- reset branches, because most reset values are overwritten before they are
  read
- the ASAP7 macro branch of the RAM wrappers, which simulation does not build
- assertions, macro calls and every `` `ifdef `` or `` `ifndef `` block
- lines with no operator from section 3

A line is control when an underscore-separated part of one of its identifiers
is one of `state`, `valid`, `ready`, `fire`, `grant`, `granted`, `busy`,
`done`, `first`, `last`, `full`, `empty`, `count`, `cnt`, `left`, `ptr`,
`pointer`, `head`, `tail`, `credit`, `pending`, `outstanding`, `kill`,
`stall`, `start`, `abort`, `issue`, `en`, `enable`, `push`, `pop` or `flush`.
Every other line is datapath.

Each unit's lines are shuffled by `shuf`, which reads a byte stream hashed
from the seed. The units are then visited in alphabetical order, one line per
visit, until each class holds 15 lines. The fault of a line is picked from the
operators that apply to it, with a generator seeded by the seed and the
line's location. Later draws use a new seed and only add rows. A row leaves
the table only when its mutant does not build or its line no longer exists.
New rows take the ids after the highest one. Rows 31 to 34 come from a second
draw with the seed `moab-me-mutants-2` and two lines of each class, which
gave the coarse search its first row.

## 3 Operators

The faults are taken from this list:

- `==` and `!=` exchanged, `&&` and `||` exchanged, `&` and `|` exchanged
- `+` and `-` exchanged
- `<` to `<=`, `<=` to `<`, `>` to `>=`, `>=` to `>`
- `!` or `~` removed
- `1'b0` and `1'b1` exchanged, `'0` and `'1` exchanged
- a constant bit index or shift amount increased by one
- the arms of `?:` swapped

The bounds of a part-select and the constant index of an assignment target
are left alone, because such faults mostly change a width or drive a signal
twice.

## 4 Rows

The table gives each mutant, the test that must catch it and its result.
`make mutants-ci` runs the rows of every unit whose unit test passes, which
is now every row.
`run.sh` reports `killed`, `survived`, `equivalent`, `misplaced`,
`no-build`, `timeout` or `not-run` for every row. The old text must sit at
the row's line, so a row whose line has moved is reported `misplaced` with
the lines that now hold its text, and fails the run. A table line that does
not parse as a row fails the run too. A row whose result names eqy is proved
again on every run: eqy compares the module of the row's line against its
mutant. A survivor is listed here as equivalent once eqy proves it so, and
as waived with its reason in section 5. A row passes only when it is killed,
proved equivalent while listed so, or survives while waived.

| Id | Unit | Location | Class | Old text | New text | Test | Result |
|----|------|----------|-------|----------|----------|------|--------|
| 1 | axi_port | rtl/axi_port/mme_axi_wr.sv:423 | control | `wr_rsp_valid_o[w] = drop_send && (order_head.client == WrClientW'(w));` | `wr_rsp_valid_o[w] = drop_send && (order_head.client != WrClientW'(w));` | test-axi_port | killed |
| 2 | common | rtl/common/mme_ctrl_pkg.sv:108 | control | `if (kill_valid && kill_hits(kill, token.job.session, token.job.job_seq)) begin` | `if (kill_valid \|\| kill_hits(kill, token.job.session, token.job.job_seq)) begin` | test-common | killed by a new test |
| 3 | desc | rtl/desc/mme_desc.sv:305 | datapath | `found   = 1'b0;` | `found   = 1'b1;` | test-desc | killed |
| 4 | frac | rtl/frac/mme_frac_window.sv:400 | datapath | `load_q[s].block_x <= load_q[s-1].block_x;` | `load_q[s].block_x <= load_q[s+1].block_x;` | test-frac | waived, see section 5 |
| 6 | intref | rtl/intref/mme_intref.sv:311 | control | `state_d = emit_ready ? StIdle : StHandoff;` | `state_d = emit_ready ? StHandoff : StIdle;` | test-intref | killed |
| 7 | refcache | rtl/refcache/mme_refcache.sv:163 | datapath | `if (PartitionW'(part) == assigned) begin` | `if (PartitionW'(part) != assigned) begin` | test-refcache | killed by a new test |
| 8 | regs | rtl/regs/mme_regs.sv:443 | datapath | `perf_sb_q     <= perf_sb_q + 32'(perf_sb_i);` | `perf_sb_q     <= perf_sb_q - 32'(perf_sb_i);` | test-regs | killed |
| 9 | result | rtl/result/mme_result.sv:157 | control | `assign part_we               = part_fire && (part_idx_q[1:0] == 2'd3 \|\| part_last);` | `assign part_we               = part_fire && (part_idx_q[1:0] != 2'd3 \|\| part_last);` | test-result | killed |
| 10 | sched | rtl/sched/mme_sched_pick.sv:92 | datapath | `live_after[i]   = 1'b0;` | `live_after[i]   = 1'b1;` | test-sched | equivalent, eqy |
| 11 | source | rtl/source/mme_source_store.sv:115 | control | `read_enable = 1'b1;` | `read_enable = 1'b0;` | test-source | killed |
| 12 | axi_port | rtl/axi_port/mme_axi_wr.sv:136 | datapath | `picked_client = '0;` | `picked_client = '1;` | test-axi_port | waived, see section 5 |
| 13 | common | rtl/common/mme_ctrl_pkg.sv:109 | control | `result.kill = 1'b1;` | `result.kill = 1'b0;` | test-common | killed by a new test |
| 14 | desc | rtl/desc/mme_desc_issue.sv:253 | datapath | `iss_accepted_q <= iss_accepted_q + QuantumW'(1);` | `iss_accepted_q <= iss_accepted_q - QuantumW'(1);` | test-desc | killed |
| 15 | frac | rtl/frac/mme_frac.sv:225 | control | `assign out_tok_valid_o = (bank_state_q[out_ptr_q] == BankDone);` | `assign out_tok_valid_o = (bank_state_q[out_ptr_q] != BankDone);` | test-frac | killed |
| 16 | interp | rtl/interp/mme_interp_lane.sv:134 | datapath | `assign rsp_o.tag   = control_q[Latency-1].tag;` | `assign rsp_o.tag   = control_q[Latency+1].tag;` | test-interp | killed |
| 17 | intref | rtl/intref/mme_intref.sv:342 | datapath | `part_released_q <= 1'b1;` | `part_released_q <= 1'b0;` | test-intref | killed |
| 18 | refcache | rtl/refcache/mme_refcache_copy.sv:127 | datapath | `assign sb_col = coord_t'({copy_req_i.sb_x, 6'b0}) - coord_t'(RegionMargin);` | `assign sb_col = coord_t'({copy_req_i.sb_x, 6'b0}) + coord_t'(RegionMargin);` | test-refcache | killed |
| 19 | regs | rtl/regs/mme_regs.sv:410 | datapath | `pslverr_q <= !mapped \|\| (write_q && write_error);` | `pslverr_q <= !mapped && (write_q && write_error);` | test-regs | killed |
| 21 | sched | rtl/sched/mme_sched.sv:597 | control | `if ((end_count_q == '0) \|\| (deficit_q[granted_session_q] <= deficit_t'(end_count_q))) begin` | `if ((end_count_q == '1) \|\| (deficit_q[granted_session_q] <= deficit_t'(end_count_q))) begin` | test-sched | killed by a new test |
| 22 | source | rtl/source/mme_source_avg.sv:138 | datapath | `+ (job_q.bd10 ? AxiAddrW'({sb_x_q, 5'd0}) : AxiAddrW'({sb_x_q, 4'd0}));` | `+ (job_q.bd10 ? AxiAddrW'({sb_x_q, 4'd0}) : AxiAddrW'({sb_x_q, 5'd0}));` | test-source | killed |
| 23 | axi_port | rtl/axi_port/mme_axi_rd.sv:551 | datapath | `rd_rsp_o[c].err   = beat_error_q ? ErrReadError : ErrNone;` | `rd_rsp_o[c].err   = beat_error_q ? ErrNone : ErrReadError;` | test-axi_port | killed |
| 24 | common | rtl/common/mme_fifo.sv:39 | control | `assign in_ready_o  = (count_q != CountW'(Depth));` | `assign in_ready_o  = (count_q == CountW'(Depth));` | test-common | killed |
| 25 | desc | rtl/desc/mme_desc_fetch.sv:209 | datapath | `assign row_bytes = bd10 ? {width_field[14:0], 1'b0} : width_field;` | `assign row_bytes = bd10 ? width_field : {width_field[14:0], 1'b0};` | test-desc | killed |
| 27 | interp | rtl/interp/mme_interp_lane.sv:61 | control | `if (valid_q[s-1]) begin` | `if (valid_q[s+1]) begin` | test-interp | killed |
| 28 | intref | rtl/intref/mme_intref_count.sv:125 | control | `if (column_last && row_last) begin` | `if (column_last \|\| row_last) begin` | test-intref | killed |
| 29 | refcache | rtl/refcache/mme_refcache_fill.sv:327 | control | `unit_total_q <= UnitCntW'(unit_last - unit_first + StripW'(1));` | `unit_total_q <= UnitCntW'(unit_last + unit_first + StripW'(1));` | test-refcache | killed |
| 30 | regs | rtl/regs/mme_regs.sv:499 | control | `cfg_q[s].windows[win].read_en           <= wdata_q[8];` | `cfg_q[s].windows[win].read_en           <= wdata_q[9];` | test-regs | killed by a new test |
| 31 | axi_port | rtl/axi_port/mme_axi_fault.sv:130 | datapath | `) \|\| ((source_fault_i[j].job_seq == source_fault_i[k].job_seq) && (j < k)))) begin` | `) \|\| ((source_fault_i[j].job_seq == source_fault_i[k].job_seq) \|\| (j < k)))) begin` | test-axi_port | killed by a new test |
| 32 | coarse | rtl/coarse/mme_coarse_scan.sv:272 | control | `band_ready_q     <= '0;` | `band_ready_q     <= '1;` | test-coarse | killed |
| 33 | common | rtl/common/mme_reset_sync.sv:23 | datapath | `assign rst_no = sync_q[Stages-1];` | `assign rst_no = sync_q[Stages+1];` | test-common | killed |
| 34 | desc | rtl/desc/mme_desc.sv:521 | control | `kill_choice[c].seq_last  = fault_sess.next_seq - JobSeqW'(1);` | `kill_choice[c].seq_last  = fault_sess.next_seq + JobSeqW'(1);` | test-desc | killed |

## 5 Survivors

The first run of all 30 rows killed 20 and left 8 alive. Rows 11 and 22 did
not run, because `test-source` failed without a mutant (its watchdog expired
at cycle 600,001). Once the source test passed, both rows were run and
killed.

After the new tests below, a second run of all 30 rows killed 27. Rows 4 and
12 survive as waived and row 10 as equivalent. Rows 14, 21 and 22 were found
by their text a few lines from their drawn location. The rows took 1,822 s of
CPU time in all, with 230 s for the longest (row 4, which runs the whole
fractional search test).

A third run came after the coarse search, the fractional search, the
registers and the source unit were split and formatted, the scheduler was
changed to charge its cap bucket at the quantum end, and rows 31 to 34 were
drawn. `make JOBS=2 mutants-ci` ran all 33 rows in 2,247 s wall on two
cores, 2,670 s of CPU time. It killed 29, rows 4 and 12 survived as waived,
eqy proved row 10 equivalent again on the reformatted scheduler, and row 31
survived. After the new test for row 31 and a later change of the AXI port's
fault slots and of the scheduler's reset bucket, the axi_port and sched rows
were run again (`make JOBS=1 mutants MUTANTS="axi_port sched"`, 338 s wall):
rows 1, 21, 23 and 31 are killed, row 12 survives as waived and eqy proves
row 10 equivalent in 43 s. When the SAD rows of the coarse scan became a
module of their own, the line of row 32 moved from 275 to 272, and the row
was killed again (`make JOBS=1 mutants MUTANTS=32`, 78 s wall). When the
read side of the AXI port gained a busy flag for parked reads and the floor
of the outstanding-read limit, the line of row 23 moved from 509 to 551, and
the axi_port rows were run again (`MUTANT_JOBS=2 dv/mutants/run.sh
axi_port`, 207 s wall): rows 1, 23 and 31 are killed and row 12 survives as
waived. When the descriptor engine came to grant the jobs admitted before a
fetch fault, to end a session reset at the registers' clear and to discard a
fetch that TAIL no longer covers, and the registers gained their DOORBELL
outputs, the lines of rows 3, 8, 14, 19, 25, 30 and 34 moved down by one to
fifteen lines. The rows were pointed at their new lines and all seven were
killed again (`make JOBS=2 mutants MUTANTS="desc regs"`, 244 s wall). Shorter comments then moved rows 3 and 34 to lines 305 and 521. The
following table gives the analysis of each survivor.

| Id | Resolution |
|----|------------|
| 26 | Left the table. The fractional search drains its square and rectangle state in two branches selected by the RECT part of the drain, so the line that the row changed no longer exists. No row has been drawn in its place. |
| 20 | Left the table. The result writer's last-partition compare now selects the last index by the job's RECT flag, so the line that the row changed no longer exists. No row has been drawn in its place. |
| 5 | Left the table. The interpolator's filters were rewritten to share sample multiples per line, and the sample reversal of mirrored phases that the row changed no longer exists. No row has been drawn in its place. |
| 2, 13 | `tb_mme_common` now checks `apply_kill` on 4,000 random tokens against the kill rule of the interface specification (sections 9.2 to 9.4). Both rows are killed. |
| 30 | `tb_mme_regs` now writes the two enables of a window apart and reads them back. The row is killed. |
| 31 | The fault slots keep, of faults of one session that arrive in the same cycle, the oldest job's, and a tie the lower source. The mutant lets a lower source hold back a higher one with an older job, so neither is kept. `tb_mme_axi_port` now sends, in one cycle, a fault of job 6 on source 0 and a fault of job 5 on source 1, and expects job 5's fault at the output. The row is killed. |
| 10 | eqy proves the mutant equivalent. `live_after` is overwritten for every session below `NumSess`, and elsewhere it is only ANDed with a request that is zero. |
| 12 | Waived. `picked_client` differs only while no client is granted, and the window stage loads it only when a grant is present, so the mutant is equivalent at every register. eqy on `mme_axi_port` did not finish its partition step within 20 minutes, so the proof is not done. |
| 4 | Waived. The mutant reads `load_q[5]`, one past the last stage. Verilator 5.052 wraps that read to `load_q[1]`, so stage 3 still carries the original `block_x` and no Verilator test can see the fault. A simulator that returns X for the read would select the wrong source columns. |
| 7 | The partition just filled keeps its age and every other partition is set to age 0, which changes only the choice of victim. `tb_mme_refcache` now ends with ten one-SB jobs of five sessions sent one at a time, so every partition is free at each choice, and checks that a session without a partition takes the one whose last SB is the oldest. The row is killed. |
| 21 | After a VoD quantum that ends with no SB, the mutant keeps the visit open while the session has deficit, and the RTL moves the pointer on. Section 8.4 of the interface specification now states the RTL rule. `tb_mme_sched` ends the first quantum of one of three VoD sessions with no SB and checks the next five grants, including the deficit carried into that session's next visit. The row is killed. |
