+incdir+rtl/common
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
dv/formal/recon/ksc_formal_recon.sv
dv/tb/tb_ksc_common_pkg.sv
dv/formal/sim/tb_formal_pkg.sv
dv/formal/sim/tb_formal_recon.sv
