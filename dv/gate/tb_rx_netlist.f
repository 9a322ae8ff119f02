// Back-to-back testbench around a receive netlist; the netlist and cell models are added by the caller
-f rtl/tx.f
+define+KSC_TB_RX_NETLIST
-f rtl/macros.f
-f dv/tb/tb_units.f
