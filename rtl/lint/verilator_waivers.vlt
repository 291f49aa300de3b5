`verilator_config

// The assertion macros read rst_ni in disable iff, which Verilator counts as a synchronous use
// beside the asynchronous reset of the same flops.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// Package constants serve the units that import them, and no one build uses every one.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
