+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/common/ksc_ram_1r1w.sv
rtl/rx/ksc_rx_counters.sv
dv/tb/tb_ksc_common_pkg.sv
dv/tb/tb_ksc_clock.sv
dv/unit/control/tb_rx_counters.sv
