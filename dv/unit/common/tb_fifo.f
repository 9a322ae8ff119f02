+incdir+rtl/common
rtl/common/ksc_rst_sync.sv
rtl/common/ksc_fifo.sv
dv/tb/tb_ksc_common_pkg.sv
dv/unit/common/tb_ksc_fifo.sv
