// Transmit build, top ksc_tx_top
-f rtl/common.f
rtl/tx/ksc_tx_coder_pkg.sv
rtl/tx/ksc_tx_ingest_history.sv
rtl/tx/ksc_tx_ingest.sv
rtl/tx/ksc_tx_coder_extract.sv
rtl/tx/ksc_tx_coder_mask.sv
rtl/tx/ksc_tx_coder_size.sv
rtl/tx/ksc_tx_coder_pack.sv
rtl/tx/ksc_tx_coder_emit.sv
rtl/tx/ksc_tx_coder.sv
rtl/tx/ksc_tx_sched_pkg.sv
rtl/tx/ksc_tx_sched_queue.sv
rtl/tx/ksc_tx_sched_prefetch.sv
rtl/tx/ksc_tx_sched.sv
rtl/tx/ksc_tx_emit.sv
rtl/tx/ksc_tx_framer.sv
rtl/tx/ksc_tx_lane.sv
rtl/tx/ksc_tx_return.sv
rtl/tx/ksc_tx_regs.sv
rtl/tx/ksc_tx_pair_state.sv
rtl/tx/ksc_tx_top.sv
