+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/common/ksc_fifo.sv
rtl/common/ksc_ram_1r1w.sv
rtl/tx/ksc_tx_regs.sv
rtl/tx/ksc_tx_ingest_history.sv
rtl/tx/ksc_tx_ingest.sv
dv/tb/tb_ksc_common_pkg.sv
dv/tb/tb_ksc_clock.sv
dv/unit/txlink/tb_tx_stream_pkg.sv
dv/unit/txlink/tb_tx_ingest.sv
