// ============================================================================
// mme_assert.svh : concurrent assertion macros
// ============================================================================

`ifndef MME_ASSERT_SVH
`define MME_ASSERT_SVH

// Assertions compile only for simulation. Synthesis and the formal flow
// define SYNTHESIS or MME_NO_SVA, because yosys takes no implication.
`ifdef SYNTHESIS
`define MME_NO_SVA
`endif
`ifdef MME_NO_SVA
`define MME_ASSERT(name, prop, clk, rst_n)
`define MME_ASSERT_KNOWN(name, sig, clk, rst_n)
`define MME_COVER(name, prop, clk, rst_n)
`else
`define MME_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");
`define MME_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (!$isunknown(sig))) \
    else $error("assertion %s failed", `"name`");
`define MME_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`endif

// valid must hold with stable payload until ready
`define MME_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  `MME_ASSERT(name``_hold, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

`endif
