+incdir+rtl/common
rtl/common/ksc_ram_1r1w.sv
dv/tb/tb_ksc_common_pkg.sv
dv/unit/common/tb_ksc_ram.sv
