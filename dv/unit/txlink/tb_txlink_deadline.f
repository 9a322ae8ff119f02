+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/common/ksc_crc_pkg.sv
rtl/common/ksc_fifo.sv
rtl/common/ksc_crc32.sv
rtl/common/ksc_ram_1r1w.sv
rtl/common/ksc_lane_align.sv
rtl/tx/ksc_tx_regs.sv
rtl/tx/ksc_tx_return.sv
rtl/tx/ksc_tx_sched_pkg.sv
rtl/tx/ksc_tx_sched_queue.sv
rtl/tx/ksc_tx_sched_prefetch.sv
rtl/tx/ksc_tx_sched.sv
rtl/tx/ksc_tx_emit.sv
rtl/tx/ksc_tx_framer.sv
rtl/tx/ksc_tx_lane.sv
dv/tb/tb_ksc_common_pkg.sv
dv/tb/tb_ksc_clock.sv
dv/unit/txlink/tb_txlink_harness.sv
dv/unit/txlink/tb_txlink_deadline.sv
