// Lint waivers for the build lint, each with its reason
`verilator_config

// The synchronized reset is meant to drive the asynchronous resets of every
// flop behind it, while its own flops see the raw reset
lint_off -rule SYNCASYNCNET -file "*rtl/common/ksc_rst_sync.sv"

// Shared packages hold constants and functions for both builds, and each build uses only part of them
lint_off -rule UNUSEDPARAM -file "*rtl/common/ksc_*pkg.sv"

// The assertion macros disable every check while the reset is low, which
// Verilator counts as a synchronous use of the asynchronous reset net. The
// design logic itself never reads a reset as data.
lint_off -rule SYNCASYNCNET
