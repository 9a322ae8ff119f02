+incdir+rtl/common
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
dv/formal/sim/tb_formal_pair.sv
