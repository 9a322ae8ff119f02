+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/common/ksc_ram_1r1w.sv
rtl/rx/ksc_rx_recon_pkg.sv
rtl/rx/ksc_rx_recon_ref.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/common/ksc_formal_choice.sv
dv/formal/recon/ksc_formal_ref.sv
dv/formal/sim/tb_formal_ref.sv
