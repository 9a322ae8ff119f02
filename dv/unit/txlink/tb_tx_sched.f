+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/common/ksc_crc_pkg.sv
rtl/common/ksc_fifo.sv
rtl/tx/ksc_tx_sched_pkg.sv
rtl/tx/ksc_tx_sched_queue.sv
rtl/tx/ksc_tx_sched_prefetch.sv
rtl/tx/ksc_tx_sched.sv
dv/tb/tb_ksc_common_pkg.sv
dv/tb/tb_ksc_clock.sv
dv/unit/txlink/tb_tx_sched.sv
