+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/common/ksc_fifo.sv
rtl/common/ksc_ram_1r1w.sv
rtl/common/ksc_cell_store.sv
rtl/rx/ksc_rx_release_pkg.sv
rtl/rx/ksc_rx_timebase.sv
rtl/rx/ksc_rx_release_table.sv
rtl/rx/ksc_rx_release_free.sv
rtl/rx/ksc_rx_release_sched.sv
rtl/rx/ksc_rx_release_port.sv
rtl/rx/ksc_rx_release.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/common/ksc_formal_choice.sv
dv/formal/common/ksc_formal_rounds.sv
dv/formal/release/ksc_formal_timebase.sv
dv/formal/release/ksc_formal_release.sv
dv/tb/tb_ksc_common_pkg.sv
dv/formal/sim/tb_formal_release.sv
