// Lint waivers for the build lint, each with its reason
`verilator_config

// The synchronized reset is meant to drive the asynchronous resets of every
// flop behind it, while its own flops see the raw reset
lint_off -rule SYNCASYNCNET -file "*rtl/common/ksc_rst_sync.sv"

// Shared packages hold constants and functions for both builds, and each build uses only part of them
lint_off -rule UNUSEDPARAM -file "*rtl/common/ksc_*pkg.sv"

// The flop limit is only read on the macro path, which lint does not take
lint_off -rule UNUSEDPARAM -file "*rtl/common/ksc_ram_1r1w.sv" -match "*FlopLimitBits*"

// The release scheduler picks the version of a round by its strobe index and
// never reads the switch round's number
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx/ksc_rx_release_sched.sv" -match "*'version_i'[86:71]*"
