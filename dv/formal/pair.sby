[tasks]
d3
spec_d3
spec_d3_fair

[options]
d3: mode bmc
d3: depth 8
spec_d3: mode prove
spec_d3: depth 8
spec_d3_fair: mode prove
spec_d3_fair: depth 12

[engines]
d3: smtbmc yices
spec_d3: smtbmc yices
spec_d3_fair: smtbmc yices

[script]
d3: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=1 --top ksc_formal_pair ksc_pkg.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pair.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_pair_encode.sv ksc_formal_pair_decode.sv ksc_formal_pair.sv
spec_d3: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=1 -G SPEC_SOURCE=1 --top ksc_formal_pair ksc_pkg.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pair.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_pair_encode.sv ksc_formal_pair_decode.sv ksc_formal_pair.sv
spec_d3_fair: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=1 -G SPEC_SOURCE=1 -G INDUCTION=1 --top ksc_formal_pair ksc_pkg.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pair.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_pair_encode.sv ksc_formal_pair_decode.sv ksc_formal_pair.sv
prep -top ksc_formal_pair
memory_map -rom-only
opt_clean

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
rtl/rx/ksc_rx_recon_pkg.sv
rtl/rx/ksc_rx_recon_decode.sv
rtl/rx/ksc_rx_recon_pair.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/recon/ksc_formal_decode.sv
dv/formal/recon/ksc_formal_choose.sv
dv/formal/recon/ksc_formal_encode.sv
dv/formal/recon/ksc_formal_pair_encode.sv
dv/formal/recon/ksc_formal_pair_decode.sv
dv/formal/recon/ksc_formal_pair.sv
