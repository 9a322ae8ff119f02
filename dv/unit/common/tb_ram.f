+incdir+rtl/common
rtl/common/ksc_ram_1r1w.sv
dv/unit/common/tb_ksc_ram.sv
