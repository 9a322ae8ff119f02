[tasks]
word
word_bounded
timing
timing_nocells
records
records_short

[options]
vcd_sim on
word: mode prove
word: timeout 600
word_bounded: mode bmc
word_bounded: depth 70
word_bounded: timeout 1500
timing: mode bmc
timing: depth 100
timing_nocells: mode bmc
timing_nocells: depth 100
records: mode prove
records: timeout 900
records_short: mode bmc
records_short: depth 100

[engines]
word: abc pdr
word_bounded: abc bmc3
timing: abc bmc3
timing_nocells: abc bmc3
records: abc pdr
records_short: abc bmc3

[script]
word: read_slang --keep-hierarchy -D SYNTHESIS -D FORMAL ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_release.sv
records: read_slang --keep-hierarchy -D SYNTHESIS -D FORMAL ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_release.sv
word_bounded: read_slang --keep-hierarchy -D SYNTHESIS -D FORMAL ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_release.sv
timing: read_slang --keep-hierarchy -D SYNTHESIS -D FORMAL -G PERIOD=32 -G LATENCY=64 ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_release.sv
timing_nocells: read_slang --keep-hierarchy -D SYNTHESIS -D FORMAL -G PERIOD=32 -G LATENCY=64 -G CELLS=0 ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_release.sv
records_short: read_slang --keep-hierarchy -D SYNTHESIS -D FORMAL -G PERIOD=32 -G LATENCY=64 ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_release.sv
hierarchy -top ksc_formal_release
cutpoint ksc_cell_store*
timing: chformal -remove ksc_formal_release/WordRecords
timing_nocells: chformal -remove ksc_formal_release/WordRecords
records: chformal -remove ksc_formal_release/WordWhenDue ksc_formal_release/WordOnlyWhenDue
records_short: chformal -remove ksc_formal_release/WordWhenDue ksc_formal_release/WordOnlyWhenDue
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
