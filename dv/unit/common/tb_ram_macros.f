+incdir+rtl/common
+define+KSC_ASAP7_MACROS
-f rtl/macros.f
rtl/common/ksc_ram_1r1w.sv
dv/unit/common/tb_ksc_ram.sv
