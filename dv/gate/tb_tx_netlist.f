// Back-to-back testbench around a transmit netlist; the netlist and cell models are added by the caller
-f rtl/rx.f
-f rtl/macros.f
-f dv/tb/tb_units.f
