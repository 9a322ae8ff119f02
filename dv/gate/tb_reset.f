// Reset test around a netlist; the netlist and cell models are added by the caller
-f rtl/macros.f
dv/gate/tb_ksc_gate_reset.sv
