[tasks]
word
word_bounded

[options]
word: mode prove
word: timeout 600
word_bounded: mode bmc
word_bounded: depth 70
word_bounded: timeout 1500

[engines]
word: abc pdr
word_bounded: abc bmc3

[script]
read_slang --keep-hierarchy -D SYNTHESIS -D FORMAL ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_release.sv
hierarchy -top ksc_formal_release
cutpoint ksc_cell_store*
prep -top ksc_formal_release
flatten
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
rtl/common/ksc_fifo.sv
rtl/common/ksc_ram_1r1w.sv
rtl/common/ksc_cell_store.sv
rtl/rx/ksc_rx_release_pkg.sv
rtl/rx/ksc_rx_timebase.sv
rtl/rx/ksc_rx_release_table.sv
rtl/rx/ksc_rx_release_sched.sv
rtl/rx/ksc_rx_release_port.sv
rtl/rx/ksc_rx_release.sv
dv/formal/release/ksc_formal_release.sv
