+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/tx/ksc_tx_coder_pkg.sv
rtl/tx/ksc_tx_coder_extract.sv
rtl/tx/ksc_tx_coder_mask.sv
rtl/tx/ksc_tx_coder_size.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/recon/ksc_formal_choose.sv
dv/formal/recon/ksc_formal_encode.sv
dv/formal/coder/ksc_formal_size.sv
dv/formal/sim/tb_formal_pkg.sv
dv/formal/sim/tb_formal_size.sv
