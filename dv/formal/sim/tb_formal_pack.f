+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/common/ksc_fifo.sv
rtl/rx/ksc_rx_recon_pkg.sv
rtl/rx/ksc_rx_recon_pack.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/pack/ksc_formal_pack.sv
dv/formal/sim/tb_formal_pack.sv
