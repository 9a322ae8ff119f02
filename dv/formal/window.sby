[tasks]
once
expected

[options]
mode prove
expected: depth 4

[engines]
once: abc pdr
expected: smtbmc yices

[script]
once: read_slang -D SYNTHESIS -D FORMAL ksc_pkg.sv ksc_rx_segment_window.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_window.sv
expected: read_slang -D SYNTHESIS -D FORMAL -G TX_RULES=1 ksc_pkg.sv ksc_rx_segment_window.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_window.sv
prep -top ksc_formal_window
once: chformal -remove ksc_formal_window/ReplayMovesForward
expected: chformal -remove ksc_formal_window/ReplayDeliversOnce

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
rtl/rx/ksc_rx_segment_window.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/common/ksc_formal_choice.sv
dv/formal/window/ksc_formal_window.sv
