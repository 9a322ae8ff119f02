+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/tx/ksc_tx_coder_pkg.sv
rtl/tx/ksc_tx_coder_pack.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/coder/ksc_formal_coder_pack.sv
dv/formal/sim/tb_formal_coder_pack.sv
