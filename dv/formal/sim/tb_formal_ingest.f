+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/common/ksc_ram_1r1w.sv
rtl/tx/ksc_tx_ingest_history.sv
rtl/tx/ksc_tx_ingest.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/ingest/ksc_formal_ingest.sv
dv/formal/sim/tb_formal_ingest.sv
