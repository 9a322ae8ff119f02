+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/common/ksc_ram_1r1w.sv
rtl/rx/ksc_rx_control_pkg.sv
rtl/rx/ksc_rx_timebase.sv
rtl/rx/ksc_rx_forward.sv
rtl/rx/ksc_rx_map.sv
rtl/rx/ksc_rx_counters.sv
rtl/rx/ksc_rx_control.sv
dv/tb/tb_ksc_common_pkg.sv
dv/tb/tb_ksc_clock.sv
dv/tb/tb_ksc_apb_if.sv
dv/unit/control/tb_rx_control.sv
