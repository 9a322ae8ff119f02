[tasks]
store

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top ksc_formal_ref ksc_pkg.sv ksc_ram_1r1w.sv ksc_rx_recon_pkg.sv ksc_rx_recon_ref.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_ref.sv
prep -top ksc_formal_ref

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
rtl/common/ksc_ram_1r1w.sv
rtl/rx/ksc_rx_recon_pkg.sv
rtl/rx/ksc_rx_recon_ref.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/common/ksc_formal_choice.sv
dv/formal/recon/ksc_formal_ref.sv
