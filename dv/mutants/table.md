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

The table gives each mutant, the test that must catch it and the result of the
last run (`killed`, `survived`, `no-build`, `timeout` or `not run`).

| Id | Unit | Location | Class | Old text | New text | Test | Result |
|----|------|----------|-------|----------|----------|------|--------|
| 1 | axi_port | rtl/axi_port/mme_axi_wr.sv:452 | control | `wr_rsp_valid_o[w] = drop_send && (order_head.client == WrClientW'(w));` | `wr_rsp_valid_o[w] = drop_send && (order_head.client != WrClientW'(w));` | test-axi_port | not run |
| 2 | common | rtl/common/mme_ctrl_pkg.sv:106 | control | `if (kill_valid && kill_hits(kill, token.job.session, token.job.job_seq)) begin` | `if (kill_valid \|\| kill_hits(kill, token.job.session, token.job.job_seq)) begin` | test-common | not run |
| 3 | desc | rtl/desc/mme_desc.sv:181 | datapath | `found   = 1'b0;` | `found   = 1'b1;` | test-desc | not run |
| 4 | frac | rtl/frac/mme_frac_window.sv:283 | datapath | `load_q[s].block_x <= load_q[s-1].block_x;` | `load_q[s].block_x <= load_q[s+1].block_x;` | test-frac | not run |
| 5 | interp | rtl/interp/mme_interp_filter.sv:66 | datapath | `assign ordered[k] = mirror ? samples_i[FilterTaps-1-k] : samples_i[k];` | `assign ordered[k] = mirror ? samples_i[k] : samples_i[FilterTaps-1-k];` | test-interp | not run |
| 6 | intref | rtl/intref/mme_intref.sv:291 | control | `state_d = emit_ready ? StIdle : StHandoff;` | `state_d = emit_ready ? StHandoff : StIdle;` | test-intref | not run |
| 7 | refcache | rtl/refcache/mme_refcache.sv:161 | datapath | `if (PartitionW'(part) == assigned) begin` | `if (PartitionW'(part) != assigned) begin` | test-refcache | not run |
| 8 | regs | rtl/regs/mme_regs.sv:345 | datapath | `perf_sb_q     <= perf_sb_q + 32'(perf_sb_i);` | `perf_sb_q     <= perf_sb_q - 32'(perf_sb_i);` | test-regs | not run |
| 9 | result | rtl/result/mme_result.sv:125 | control | `assign part_we         = part_fire && (part_idx_q[1:0] == 2'd3 \|\| part_last);` | `assign part_we         = part_fire && (part_idx_q[1:0] != 2'd3 \|\| part_last);` | test-result | not run |
| 10 | sched | rtl/sched/mme_sched_pick.sv:92 | datapath | `live_after[i]   = 1'b0;` | `live_after[i]   = 1'b1;` | test-sched | not run |
| 11 | source | rtl/source/mme_source_store.sv:77 | control | `read_enable = 1'b1;` | `read_enable = 1'b0;` | test-source | not run |
| 12 | axi_port | rtl/axi_port/mme_axi_wr.sv:140 | datapath | `picked_client = '0;` | `picked_client = '1;` | test-axi_port | not run |
| 13 | common | rtl/common/mme_ctrl_pkg.sv:107 | control | `result.kill = 1'b1;` | `result.kill = 1'b0;` | test-common | not run |
| 14 | desc | rtl/desc/mme_desc.sv:477 | datapath | `iss_accepted_q <= iss_accepted_q + QuantumW'(1);` | `iss_accepted_q <= iss_accepted_q - QuantumW'(1);` | test-desc | not run |
| 15 | frac | rtl/frac/mme_frac.sv:212 | control | `assign out_tok_valid_o = (bank_state_q[out_ptr_q] == BankDone);` | `assign out_tok_valid_o = (bank_state_q[out_ptr_q] != BankDone);` | test-frac | not run |
| 16 | interp | rtl/interp/mme_interp_lane.sv:129 | datapath | `assign rsp_o.tag   = control_q[Latency-1].tag;` | `assign rsp_o.tag   = control_q[Latency+1].tag;` | test-interp | not run |
| 17 | intref | rtl/intref/mme_intref.sv:322 | datapath | `part_released_q <= 1'b1;` | `part_released_q <= 1'b0;` | test-intref | not run |
| 18 | refcache | rtl/refcache/mme_refcache_copy.sv:56 | datapath | `assign sb_col    = coord_t'({copy_req_i.sb_x, 6'b0}) - coord_t'(RegionMargin);` | `assign sb_col    = coord_t'({copy_req_i.sb_x, 6'b0}) + coord_t'(RegionMargin);` | test-refcache | not run |
| 19 | regs | rtl/regs/mme_regs.sv:312 | datapath | `pslverr_q <= !mapped \|\| (write_q && write_error);` | `pslverr_q <= !mapped && (write_q && write_error);` | test-regs | not run |
| 20 | result | rtl/result/mme_result.sv:124 | control | `assign part_last       = part_idx_q == PartIdxW'(NumParts - 1);` | `assign part_last       = part_idx_q == PartIdxW'(NumParts + 1);` | test-result | not run |
| 21 | sched | rtl/sched/mme_sched.sv:530 | control | `if ((end_count_q == '0) \|\| (deficit_q[granted_session_q] <= deficit_t'(end_count_q))) begin` | `if ((end_count_q == '1) \|\| (deficit_q[granted_session_q] <= deficit_t'(end_count_q))) begin` | test-sched | not run |
| 22 | source | rtl/source/mme_source_avg.sv:135 | datapath | `+ (job_q.bd10 ? AxiAddrW'({sb_x_q, 5'd0}) : AxiAddrW'({sb_x_q, 4'd0}));` | `+ (job_q.bd10 ? AxiAddrW'({sb_x_q, 4'd0}) : AxiAddrW'({sb_x_q, 5'd0}));` | test-source | not run |
| 23 | axi_port | rtl/axi_port/mme_axi_rd.sv:427 | datapath | `rd_rsp_o[c].err    = beat_error_q ? ErrReadError : ErrNone;` | `rd_rsp_o[c].err    = beat_error_q ? ErrNone : ErrReadError;` | test-axi_port | not run |
| 24 | common | rtl/common/mme_fifo.sv:37 | control | `assign in_ready_o  = (count_q != CountW'(Depth));` | `assign in_ready_o  = (count_q == CountW'(Depth));` | test-common | not run |
| 25 | desc | rtl/desc/mme_desc_fetch.sv:203 | datapath | `assign row_bytes     = bd10 ? {width_field[14:0], 1'b0} : width_field;` | `assign row_bytes     = bd10 ? width_field : {width_field[14:0], 1'b0};` | test-desc | not run |
| 26 | frac | rtl/frac/mme_frac.sv:403 | control | `end else if (drain_read && (out_ptr_q == 1'(b))) begin` | `end else if (drain_read && (out_ptr_q != 1'(b))) begin` | test-frac | not run |
| 27 | interp | rtl/interp/mme_interp_lane.sv:62 | control | `if (valid_q[s-1]) begin` | `if (valid_q[s+1]) begin` | test-interp | not run |
| 28 | intref | rtl/intref/mme_intref.sv:345 | control | `if (column_last && row_last) begin` | `if (column_last \|\| row_last) begin` | test-intref | not run |
| 29 | refcache | rtl/refcache/mme_refcache_fill.sv:327 | control | `unit_total_q <= UnitCntW'(unit_last - unit_first + StripW'(1));` | `unit_total_q <= UnitCntW'(unit_last + unit_first + StripW'(1));` | test-refcache | not run |
| 30 | regs | rtl/regs/mme_regs.sv:405 | control | `cfg_q[s].windows[win].read_en           <= wdata_q[8];` | `cfg_q[s].windows[win].read_en           <= wdata_q[9];` | test-regs | not run |
