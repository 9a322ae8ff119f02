+incdir+rtl/common
rtl/common/ksc_pkg.sv
dv/formal/recon/ksc_formal_choose.sv
dv/formal/recon/ksc_formal_encode.sv
dv/formal/recon/ksc_formal_decode.sv
dv/formal/recon/ksc_formal_pair_encode.sv
dv/formal/recon/ksc_formal_pair_decode.sv
dv/formal/recon/ksc_formal_pair_roundtrip.sv
dv/formal/sim/tb_formal_pkg.sv
dv/formal/sim/tb_formal_pair_roundtrip.sv
