+incdir+rtl/common
rtl/common/ksc_pkg.sv
rtl/common/ksc_ram_1r1w.sv
rtl/tx/ksc_tx_coder_pkg.sv
rtl/tx/ksc_tx_coder_extract.sv
rtl/tx/ksc_tx_coder_mask.sv
rtl/tx/ksc_tx_coder_size.sv
rtl/tx/ksc_tx_coder_emit.sv
rtl/tx/ksc_tx_coder_pack.sv
rtl/tx/ksc_tx_coder.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/recon/ksc_formal_choose.sv
dv/formal/recon/ksc_formal_encode.sv
dv/formal/coder/ksc_formal_emit.sv
dv/formal/sim/tb_formal_emit.sv
