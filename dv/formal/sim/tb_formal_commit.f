+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/rx/ksc_rx_timebase.sv
rtl/rx/ksc_rx_map.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/commit/ksc_formal_commit.sv
dv/formal/sim/tb_formal_commit.sv
