[tasks]
d3
d5
d5_raw
d5_sparse
d5_rice

[options]
mode bmc
timeout 900
d3: depth 32
d5: depth 42
d5_raw: depth 42
d5_sparse: depth 42
d5_rice: depth 42

[engines]
abc bmc3

[script]
d3: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=1 -G MAX_CYCLES=30 --top ksc_formal_recon ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon.sv ksc_formal_recon.sv
d5: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=40 --top ksc_formal_recon ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon.sv ksc_formal_recon.sv
d5_raw: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=40 -G MODE=1 --top ksc_formal_recon ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon.sv ksc_formal_recon.sv
d5_sparse: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=40 -G MODE=2 --top ksc_formal_recon ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon.sv ksc_formal_recon.sv
d5_rice: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MAX_CYCLES=40 -G MODE=3 --top ksc_formal_recon ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_rx_recon_pkg.sv ksc_rx_recon_decode.sv ksc_rx_recon_pack.sv ksc_rx_recon.sv ksc_formal_recon.sv
prep -top ksc_formal_recon

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
rtl/common/ksc_fifo.sv
rtl/common/ksc_ram_1r1w.sv
rtl/tx/ksc_tx_coder_pkg.sv
rtl/tx/ksc_tx_coder_extract.sv
rtl/tx/ksc_tx_coder_size.sv
rtl/tx/ksc_tx_coder_emit.sv
rtl/tx/ksc_tx_coder_pack.sv
rtl/tx/ksc_tx_coder.sv
rtl/rx/ksc_rx_recon_pkg.sv
rtl/rx/ksc_rx_recon_decode.sv
rtl/rx/ksc_rx_recon_pack.sv
rtl/rx/ksc_rx_recon.sv
dv/formal/recon/ksc_formal_recon.sv
