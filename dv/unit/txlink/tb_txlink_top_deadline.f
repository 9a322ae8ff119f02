-f rtl/tx.f
dv/tb/tb_ksc_common_pkg.sv
dv/tb/tb_ksc_clock.sv
dv/unit/txlink/tb_tx_deadline_check.sv
dv/unit/txlink/tb_txlink_top.sv
dv/unit/txlink/tb_txlink_top_deadline.sv
