+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/tx/ksc_tx_pair_state.sv
dv/tb/tb_ksc_common_pkg.sv
dv/tb/tb_ksc_clock.sv
dv/unit/txlink/tb_tx_pair_state.sv
