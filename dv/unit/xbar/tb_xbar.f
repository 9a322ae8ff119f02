+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/common/ksc_ram_1r1w.sv
rtl/common/ksc_cell_store.sv
rtl/rx/ksc_rx_voq.sv
rtl/rx/ksc_rx_xbar.sv
dv/tb/tb_ksc_common_pkg.sv
dv/unit/xbar/tb_xbar.sv
