[tasks]
d3
d5

[options]
mode prove
d3: depth 6
d5: depth 9

[engines]
smtbmc yices

[script]
d3: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=1 -G MAX_CYCLES=4 --top ksc_formal_rx_decode ksc_pkg.sv ksc_rx_recon_decode.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_rx_decode.sv
d5: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=7 --top ksc_formal_rx_decode ksc_pkg.sv ksc_rx_recon_decode.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_rx_decode.sv
prep -top ksc_formal_rx_decode
memory_map -rom-only
opt_clean

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
rtl/rx/ksc_rx_recon_decode.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/recon/ksc_formal_decode.sv
dv/formal/recon/ksc_formal_rx_decode.sv
