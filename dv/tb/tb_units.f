// Back-to-back testbench units, shared by the RTL and netlist file lists
+incdir+dv/tb
dv/tb/tb_ksc_common_pkg.sv
dv/tb/tb_ksc_pkg.sv
dv/tb/tb_ksc_channel.sv
dv/tb/tb_ksc_ingest.sv
dv/tb/tb_ksc_apb.sv
dv/tb/tb_ksc_port_sink.sv
dv/tb/tb_ksc_release_check.sv
dv/tb/tb_ksc_latency.sv
dv/tb/tb_ksc_tx_host.sv
dv/tb/tb_ksc_builds.sv
dv/tb/tb_ksc_top.sv
