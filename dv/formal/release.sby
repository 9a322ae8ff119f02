[tasks]
records
timing
timing_short
timing_dense
timing_long

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
records: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module ksc_cell_store --top ksc_formal_release ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_release.sv
timing: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module ksc_cell_store --top ksc_formal_release ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_release.sv
timing_short: read_slang -D SYNTHESIS -D FORMAL -G PERIOD=360 -G LATENCY=64 --blackboxed-module ksc_cell_store --top ksc_formal_release ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_release.sv
timing_long: read_slang -D SYNTHESIS -D FORMAL -G PERIOD=360 -G LATENCY=1080 --blackboxed-module ksc_cell_store --top ksc_formal_release ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_release.sv
timing_dense: read_slang -D SYNTHESIS -D FORMAL -G PERIOD=32 -G LATENCY=96 --blackboxed-module ksc_cell_store --top ksc_formal_release ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_release.sv
cutpoint -blackbox
hierarchy -top ksc_formal_release
proc
cutpoint w:u_release.item_valid w:u_release.item w:u_release.late_valid w:u_release.late_beat w:u_release.late_round w:u_release.u_port.head w:u_release.u_port.head_valid
records: chformal -remove ksc_formal_release/WordWhenDue ksc_formal_release/WordOnlyWhenDue ksc_formal_release/TimebaseMatches ksc_formal_release/IdleWithoutSlots ksc_formal_release/WalkOwed ksc_formal_release/SlotOwedMatches ksc_formal_release/SlotBehind ksc_formal_release/SlotOpening ksc_formal_release/SlotPhase ksc_formal_release/SlotWalk ksc_formal_release/SlotRetired ksc_formal_release/SlotsApart
timing: chformal -remove ksc_formal_release/WordRecords ksc_formal_release/StageRecords ksc_formal_release/TableStatus ksc_formal_release/SlotWordReady
timing_short: chformal -remove ksc_formal_release/WordRecords ksc_formal_release/StageRecords ksc_formal_release/TableStatus ksc_formal_release/SlotWordReady
timing_long: chformal -remove ksc_formal_release/WordRecords ksc_formal_release/StageRecords ksc_formal_release/TableStatus ksc_formal_release/SlotWordReady
timing_dense: chformal -remove ksc_formal_release/WordRecords ksc_formal_release/StageRecords ksc_formal_release/TableStatus ksc_formal_release/SlotWordReady
prep -top ksc_formal_release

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
