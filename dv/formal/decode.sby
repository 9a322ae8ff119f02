[tasks]
d3
d5_raw
d5_sparse
d5_rice

[options]
mode prove
d3: depth 6
d5_raw: depth 9
d5_sparse: depth 5
d5_rice: depth 7

[engines]
d3: smtbmc yices
d5_raw: smtbmc bitwuzla
d5_sparse: smtbmc bitwuzla
d5_rice: smtbmc bitwuzla

[script]
d3: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=1 -G MAX_CYCLES=4 --top ksc_formal_rx_decode ksc_pkg.sv ksc_rx_recon_decode.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_rx_decode.sv
d5_raw: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=7 -G CODING_LOW=0 -G CODING_HIGH=0 --top ksc_formal_rx_decode ksc_pkg.sv ksc_rx_recon_decode.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_rx_decode.sv
d5_sparse: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=3 -G CODING_LOW=1 -G CODING_HIGH=1 --top ksc_formal_rx_decode ksc_pkg.sv ksc_rx_recon_decode.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_rx_decode.sv
d5_rice: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=5 -G CODING_LOW=2 -G CODING_HIGH=6 --top ksc_formal_rx_decode ksc_pkg.sv ksc_rx_recon_decode.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_rx_decode.sv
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
