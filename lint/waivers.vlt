// ============================================================================
// waivers.vlt : lint waivers for the shipped RTL
// ============================================================================

`verilator_config

// Flops reset asynchronously on rst_ni while every concurrent assertion uses
// it synchronously in its disable iff, which Verilator reports as a mixed use.
lint_off -rule SYNCASYNCNET
