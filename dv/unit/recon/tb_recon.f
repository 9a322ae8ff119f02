+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/common/ksc_fifo.sv
rtl/rx/ksc_rx_recon_pkg.sv
rtl/rx/ksc_rx_recon_decode.sv
rtl/rx/ksc_rx_recon_pack.sv
rtl/rx/ksc_rx_recon.sv
dv/unit/recon/tb_ksc_rx_recon.sv
