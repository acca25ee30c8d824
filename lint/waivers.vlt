// ============================================================================
// waivers.vlt : lint waivers for the shipped RTL
// ============================================================================

`verilator_config

// Flops reset asynchronously on rst_ni while every concurrent assertion uses
// it synchronously in its disable iff, which Verilator reports as a mixed use.
lint_off -rule SYNCASYNCNET

// Tokens and job parameters travel whole through every stage and each stage
// reads only the fields it needs. Whole signals left unused are still flagged.
lint_off -rule UNUSEDSIGNAL -file "*" -match "Bits of * are not used*"

// An output left open in a named connection is unused on purpose.
lint_off -rule PINCONNECTEMPTY
