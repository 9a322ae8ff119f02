-f rtl/tx.f
dv/tb/tb_ksc_common_pkg.sv
dv/tb/tb_ksc_clock.sv
dv/unit/txlink/tb_tx_stream_pkg.sv
dv/unit/txlink/tb_txlink_overrun.sv
