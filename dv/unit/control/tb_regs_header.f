-f rtl/tx.f
-f rtl/rx.f
dv/unit/control/regs_header_dpi.c
dv/tb/tb_ksc_common_pkg.sv
dv/tb/tb_ksc_clock.sv
dv/tb/tb_ksc_apb_if.sv
+incdir+dv/unit/control
dv/unit/control/tb_regs_header.sv
