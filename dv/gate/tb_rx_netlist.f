// Back-to-back testbench around a receive netlist; the netlist and cell models are added by the caller
-f rtl/tx.f
-f rtl/macros.f
+incdir+dv/tb
dv/tb/tb_ksc_pkg.sv
dv/tb/tb_ksc_channel.sv
dv/tb/tb_ksc_ingest.sv
dv/tb/tb_ksc_apb.sv
dv/tb/tb_ksc_port_sink.sv
dv/tb/tb_ksc_release_check.sv
dv/tb/tb_ksc_tx_host.sv
dv/tb/tb_ksc_builds.sv
dv/tb/tb_ksc_top.sv
