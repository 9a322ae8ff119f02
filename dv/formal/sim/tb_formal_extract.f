+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/tx/ksc_tx_coder_pkg.sv
rtl/tx/ksc_tx_coder_extract.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/coder/ksc_formal_extract.sv
dv/formal/sim/tb_formal_pkg.sv
dv/formal/sim/tb_formal_extract.sv
