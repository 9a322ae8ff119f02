// Lint waivers for the build lint, each with its reason
`verilator_config

// The synchronized reset is meant to drive the asynchronous resets of every
// flop behind it, while its own flops see the raw reset
lint_off -rule SYNCASYNCNET -file "*rtl/common/ksc_rst_sync.sv"

// Shared packages hold constants and functions for both builds, and each build uses only part of them
lint_off -rule UNUSEDPARAM -file "*rtl/common/ksc_*pkg.sv"

// The assertion macros disable every check while the reset is low, and the
// lint counts that as a synchronous use of the asynchronous reset net. The
// ingest also gates TREADY with the synchronized reset on purpose, so that no
// beat is taken in reset and one offered in the first cycle after it is.
lint_off -rule SYNCASYNCNET

// The flop limit is only read on the macro path, which lint does not take
lint_off -rule UNUSEDPARAM -file "*rtl/common/ksc_ram_1r1w.sv" -match "*FlopLimitBits*"
