+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/common/ksc_ram_1r1w.sv
rtl/common/ksc_cell_store.sv
rtl/rx/ksc_rx_voq.sv
rtl/rx/ksc_rx_xbar.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/common/ksc_formal_choice.sv
dv/formal/common/ksc_formal_credit.sv
dv/formal/common/ksc_formal_voq_traffic.sv
dv/formal/common/ksc_formal_tracker.sv
dv/formal/xbar/ksc_formal_xbar.sv
dv/formal/xbar/ksc_formal_voq.sv
dv/formal/xbar/ksc_formal_switch.sv
dv/tb/tb_ksc_common_pkg.sv
dv/formal/sim/tb_formal_switch.sv
