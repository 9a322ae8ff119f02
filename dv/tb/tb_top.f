// Back-to-back testbench: both builds and the testbench units
-f rtl/tx.f
-f rtl/rx.f
-f dv/tb/tb_units.f
