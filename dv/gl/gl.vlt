// ============================================================================
// gl.vlt : waivers of the gate-level builds
// ============================================================================

`verilator_config

// A netlist has no parameters. mme_top gives mme_frac the same interpolator
// latency that the netlist was synthesized with by default.
lint_off -rule PINNOTFOUND -file "*mme_top.sv" -match "Parameter not found: 'InterpLatency'"
