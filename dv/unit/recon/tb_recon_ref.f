+incdir+rtl/common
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
dv/tb/tb_ksc_common_pkg.sv
dv/tb/tb_ksc_clock.sv
dv/unit/recon/tb_ksc_rx_recon_ref.sv
