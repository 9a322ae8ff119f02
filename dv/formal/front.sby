[tasks]
d3
fit_d3
d5
fit_d5
fit_d5_raw
fit_d5_sparse
fit_d5_rice

[options]
mode prove
d3: depth 8
fit_d3: depth 8
d5: depth 11
fit_d5: depth 11
fit_d5_raw: depth 11
fit_d5_sparse: depth 11
fit_d5_rice: depth 11

[engines]
smtbmc yices

[script]
d3: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=1 -G MAX_CYCLES=4 --blackboxed-module ksc_rx_recon_pair --blackboxed-module ksc_rx_recon_ref --blackboxed-module ksc_rx_recon_bitmap --top ksc_formal_front ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon_ref.sv ksc_rx_recon_pair.sv ksc_rx_recon_feed.sv ksc_rx_recon_bitmap.sv ksc_rx_recon.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_front.sv
d5: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=7 --blackboxed-module ksc_rx_recon_pair --blackboxed-module ksc_rx_recon_ref --blackboxed-module ksc_rx_recon_bitmap --top ksc_formal_front ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon_ref.sv ksc_rx_recon_pair.sv ksc_rx_recon_feed.sv ksc_rx_recon_bitmap.sv ksc_rx_recon.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_front.sv
fit_d5: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=7 -G FIT=1 --blackboxed-module ksc_rx_recon_pair --blackboxed-module ksc_rx_recon_ref --blackboxed-module ksc_rx_recon_bitmap --top ksc_formal_front ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon_ref.sv ksc_rx_recon_pair.sv ksc_rx_recon_feed.sv ksc_rx_recon_bitmap.sv ksc_rx_recon.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_front.sv
fit_d5_raw: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=7 -G FIT=1 -G CODING_LOW=0 -G CODING_HIGH=0 --blackboxed-module ksc_rx_recon_pair --blackboxed-module ksc_rx_recon_ref --blackboxed-module ksc_rx_recon_bitmap --top ksc_formal_front ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon_ref.sv ksc_rx_recon_pair.sv ksc_rx_recon_feed.sv ksc_rx_recon_bitmap.sv ksc_rx_recon.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_front.sv
fit_d5_sparse: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=7 -G FIT=1 -G CODING_LOW=1 -G CODING_HIGH=1 --blackboxed-module ksc_rx_recon_pair --blackboxed-module ksc_rx_recon_ref --blackboxed-module ksc_rx_recon_bitmap --top ksc_formal_front ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon_ref.sv ksc_rx_recon_pair.sv ksc_rx_recon_feed.sv ksc_rx_recon_bitmap.sv ksc_rx_recon.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_front.sv
fit_d5_rice: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=7 -G FIT=1 -G CODING_LOW=2 -G CODING_HIGH=6 --blackboxed-module ksc_rx_recon_pair --blackboxed-module ksc_rx_recon_ref --blackboxed-module ksc_rx_recon_bitmap --top ksc_formal_front ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon_ref.sv ksc_rx_recon_pair.sv ksc_rx_recon_feed.sv ksc_rx_recon_bitmap.sv ksc_rx_recon.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_front.sv
fit_d3: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=1 -G MAX_CYCLES=4 -G FIT=1 --blackboxed-module ksc_rx_recon_pair --blackboxed-module ksc_rx_recon_ref --blackboxed-module ksc_rx_recon_bitmap --top ksc_formal_front ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon_ref.sv ksc_rx_recon_pair.sv ksc_rx_recon_feed.sv ksc_rx_recon_bitmap.sv ksc_rx_recon.sv ksc_formal_reset.sv ksc_formal_decode.sv ksc_formal_front.sv
cutpoint -blackbox
hierarchy -top ksc_formal_front
prep -top ksc_formal_front
memory_map -rom-only
opt_clean

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
rtl/common/ksc_fifo.sv
rtl/common/ksc_ram_1r1w.sv
rtl/rx/ksc_rx_recon_pkg.sv
rtl/rx/ksc_rx_recon_decode.sv
rtl/rx/ksc_rx_recon_pack.sv
rtl/rx/ksc_rx_recon_ref.sv
rtl/rx/ksc_rx_recon_pair.sv
rtl/rx/ksc_rx_recon_feed.sv
rtl/rx/ksc_rx_recon_bitmap.sv
rtl/rx/ksc_rx_recon.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/recon/ksc_formal_decode.sv
dv/formal/recon/ksc_formal_front.sv
