+incdir+rtl/common
rtl/common/ksc_ram_1r1w.sv
rtl/common/ksc_cell_store.sv
dv/tb/tb_ksc_common_pkg.sv
dv/unit/cell_store/tb_cell_store.sv
