[tasks]
d3
d5
d5_raw
d5_sparse
d5_rice
coder_d5_raw
coder_d5_sparse
coder_d5_rice
coder_d5_auto
spec_d5

[options]
mode bmc
d3: timeout 900
d5: timeout 900
d5_raw: timeout 900
d5_sparse: timeout 900
d5_rice: timeout 900
d3: depth 32
d5: depth 42
d5_raw: depth 42
d5_sparse: depth 42
d5_rice: depth 42
coder_d5_raw: depth 19
coder_d5_sparse: depth 19
coder_d5_rice: depth 19
coder_d5_auto: depth 19
spec_d5: depth 32

[engines]
abc bmc3

[script]
d3: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=1 -G MAX_CYCLES=30 --top ksc_formal_recon ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon_ref.sv ksc_rx_recon_pair.sv ksc_rx_recon_feed.sv ksc_rx_recon_bitmap.sv ksc_rx_recon.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_coder_round.sv ksc_formal_expect.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_recon.sv
d5: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=40 --top ksc_formal_recon ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon_ref.sv ksc_rx_recon_pair.sv ksc_rx_recon_feed.sv ksc_rx_recon_bitmap.sv ksc_rx_recon.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_coder_round.sv ksc_formal_expect.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_recon.sv
d5_raw: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=40 -G MODE=1 --top ksc_formal_recon ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon_ref.sv ksc_rx_recon_pair.sv ksc_rx_recon_feed.sv ksc_rx_recon_bitmap.sv ksc_rx_recon.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_coder_round.sv ksc_formal_expect.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_recon.sv
d5_sparse: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=40 -G MODE=2 --top ksc_formal_recon ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon_ref.sv ksc_rx_recon_pair.sv ksc_rx_recon_feed.sv ksc_rx_recon_bitmap.sv ksc_rx_recon.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_coder_round.sv ksc_formal_expect.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_recon.sv
d5_rice: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=40 -G MODE=3 --top ksc_formal_recon ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon_ref.sv ksc_rx_recon_pair.sv ksc_rx_recon_feed.sv ksc_rx_recon_bitmap.sv ksc_rx_recon.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_coder_round.sv ksc_formal_expect.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_recon.sv
coder_d5_raw: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G FIRST_CYCLE=13 -G LAST_CYCLE=15 -G MODE=1 --top ksc_formal_coder ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_coder_round.sv ksc_formal_expect.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_coder.sv
coder_d5_sparse: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G FIRST_CYCLE=13 -G LAST_CYCLE=15 -G MODE=2 --top ksc_formal_coder ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_coder_round.sv ksc_formal_expect.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_coder.sv
coder_d5_rice: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G FIRST_CYCLE=13 -G LAST_CYCLE=15 -G MODE=3 --top ksc_formal_coder ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_coder_round.sv ksc_formal_expect.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_coder.sv
coder_d5_auto: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G FIRST_CYCLE=13 -G LAST_CYCLE=15 -G MODE=0 --top ksc_formal_coder ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_coder_round.sv ksc_formal_expect.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_coder.sv
spec_d5: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=30 -G SPEC_SOURCE=1 -G FIRST_CYCLE=13 -G LAST_CYCLE=15 --top ksc_formal_recon ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon_ref.sv ksc_rx_recon_pair.sv ksc_rx_recon_feed.sv ksc_rx_recon_bitmap.sv ksc_rx_recon.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_coder_round.sv ksc_formal_expect.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_recon.sv
d3: prep -top ksc_formal_recon
d5: prep -top ksc_formal_recon
d5_raw: prep -top ksc_formal_recon
d5_sparse: prep -top ksc_formal_recon
d5_rice: prep -top ksc_formal_recon
coder_d5_raw: prep -top ksc_formal_coder
coder_d5_sparse: prep -top ksc_formal_coder
coder_d5_rice: prep -top ksc_formal_coder
coder_d5_auto: prep -top ksc_formal_coder
spec_d5: prep -top ksc_formal_recon

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
rtl/common/ksc_fifo.sv
rtl/common/ksc_ram_1r1w.sv
rtl/tx/ksc_tx_coder_pkg.sv
rtl/tx/ksc_tx_coder_extract.sv
rtl/tx/ksc_tx_coder_mask.sv
rtl/tx/ksc_tx_coder_size.sv
rtl/tx/ksc_tx_coder_emit.sv
rtl/tx/ksc_tx_coder_pack.sv
rtl/tx/ksc_tx_coder.sv
rtl/rx/ksc_rx_recon_pkg.sv
rtl/rx/ksc_rx_recon_decode.sv
rtl/rx/ksc_rx_recon_pack.sv
rtl/rx/ksc_rx_recon_ref.sv
rtl/rx/ksc_rx_recon_pair.sv
rtl/rx/ksc_rx_recon_feed.sv
rtl/rx/ksc_rx_recon_bitmap.sv
rtl/rx/ksc_rx_recon.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/common/ksc_formal_choice.sv
dv/formal/common/ksc_formal_coder_round.sv
dv/formal/common/ksc_formal_expect.sv
dv/formal/recon/ksc_formal_choose.sv
dv/formal/recon/ksc_formal_encode.sv
dv/formal/recon/ksc_formal_coder.sv
dv/formal/recon/ksc_formal_recon.sv
