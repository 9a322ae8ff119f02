[tasks]
d3
d5

[options]
mode prove

[engines]
abc pdr

[script]
d3: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=1 --top ksc_formal_roundtrip ksc_pkg.sv ksc_formal_encode.sv ksc_formal_decode.sv ksc_formal_roundtrip.sv
d5: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 --top ksc_formal_roundtrip ksc_pkg.sv ksc_formal_encode.sv ksc_formal_decode.sv ksc_formal_roundtrip.sv
prep -top ksc_formal_roundtrip

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
dv/formal/recon/ksc_formal_encode.sv
dv/formal/recon/ksc_formal_decode.sv
dv/formal/recon/ksc_formal_roundtrip.sv
