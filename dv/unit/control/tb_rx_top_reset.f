-f rtl/rx.f
dv/tb/tb_ksc_common_pkg.sv
dv/tb/tb_ksc_clock.sv
dv/tb/tb_ksc_apb_if.sv
+incdir+dv/unit/control
dv/unit/control/tb_rx_top_reset.sv
