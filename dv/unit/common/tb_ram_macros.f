+incdir+rtl/common
+define+KSC_ASAP7_MACROS
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/ksc_ram_1r1w.sv
dv/unit/common/tb_ksc_ram.sv
