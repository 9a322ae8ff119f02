+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/rx/ksc_rx_segment_window.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/common/ksc_formal_choice.sv
dv/formal/window/ksc_formal_window.sv
dv/tb/tb_ksc_common_pkg.sv
dv/formal/sim/tb_formal_window.sv
