+incdir+rtl/common
+define+KSC_ASAP7_MACROS
-f rtl/macros.f
rtl/common/ksc_ram_1r1w.sv
dv/tb/tb_ksc_common_pkg.sv
dv/unit/common/tb_ksc_ram.sv
