[tasks]
records
timing
timing_short
timing_dense
timing_long
timebase
timing_due

[options]
mode prove
depth 2

[engines]
records: smtbmc yices
timing: smtbmc yices
timing_short: smtbmc yices
timing_dense: smtbmc yices
timing_long: smtbmc yices
timing_due: smtbmc yices
timebase: smtbmc bitwuzla

[script]
records: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module ksc_cell_store --top ksc_formal_release ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_free.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_rounds.sv ksc_formal_release.sv
timing: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module ksc_cell_store --top ksc_formal_release ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_free.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_rounds.sv ksc_formal_release.sv
timing_short: read_slang -D SYNTHESIS -D FORMAL -G PERIOD=360 -G LATENCY=64 --blackboxed-module ksc_cell_store --top ksc_formal_release ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_free.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_rounds.sv ksc_formal_release.sv
timing_long: read_slang -D SYNTHESIS -D FORMAL -G PERIOD=360 -G LATENCY=1080 --blackboxed-module ksc_cell_store --top ksc_formal_release ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_free.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_rounds.sv ksc_formal_release.sv
timing_dense: read_slang -D SYNTHESIS -D FORMAL -G PERIOD=32 -G LATENCY=96 --blackboxed-module ksc_cell_store --top ksc_formal_release ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_free.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_rounds.sv ksc_formal_release.sv
timing_due: read_slang -D SYNTHESIS -D FORMAL -G FREE_DUE=1 --blackboxed-module ksc_cell_store --top ksc_formal_release ksc_pkg.sv ksc_fifo.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_release_pkg.sv ksc_rx_timebase.sv ksc_rx_release_table.sv ksc_rx_release_free.sv ksc_rx_release_sched.sv ksc_rx_release_port.sv ksc_rx_release.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_rounds.sv ksc_formal_release.sv
timebase: read_slang -D SYNTHESIS -D FORMAL --top ksc_formal_timebase ksc_pkg.sv ksc_rx_timebase.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_rounds.sv ksc_formal_timebase.sv
records: cutpoint -blackbox
timing: cutpoint -blackbox
timing_short: cutpoint -blackbox
timing_dense: cutpoint -blackbox
timing_long: cutpoint -blackbox
timing_due: cutpoint -blackbox
records: hierarchy -top ksc_formal_release
timing: hierarchy -top ksc_formal_release
timing_short: hierarchy -top ksc_formal_release
timing_dense: hierarchy -top ksc_formal_release
timing_long: hierarchy -top ksc_formal_release
timing_due: hierarchy -top ksc_formal_release
records: proc
timing: proc
timing_short: proc
timing_dense: proc
timing_long: proc
timing_due: proc
records: cutpoint w:u_release.item_valid w:u_release.item w:u_release.late_valid w:u_release.late_beat w:u_release.late_round w:u_release.u_port.head w:u_release.u_port.head_valid
timing: cutpoint w:u_release.item_valid w:u_release.item w:u_release.late_valid w:u_release.late_beat w:u_release.late_round w:u_release.u_port.head w:u_release.u_port.head_valid
timing_short: cutpoint w:u_release.item_valid w:u_release.item w:u_release.late_valid w:u_release.late_beat w:u_release.late_round w:u_release.u_port.head w:u_release.u_port.head_valid
timing_dense: cutpoint w:u_release.item_valid w:u_release.item w:u_release.late_valid w:u_release.late_beat w:u_release.late_round w:u_release.u_port.head w:u_release.u_port.head_valid
timing_long: cutpoint w:u_release.item_valid w:u_release.item w:u_release.late_valid w:u_release.late_beat w:u_release.late_round w:u_release.u_port.head w:u_release.u_port.head_valid
timing_due: cutpoint w:u_release.item_valid w:u_release.item w:u_release.late_valid w:u_release.late_beat w:u_release.late_round w:u_release.u_port.head w:u_release.u_port.head_valid
records: chformal -remove ksc_formal_release/WordWhenDue ksc_formal_release/WordOnlyWhenDue ksc_formal_release/TimebaseMatches ksc_formal_release/IdleWithoutSlots ksc_formal_release/WalkOwed ksc_formal_release/SlotOwedMatches ksc_formal_release/SlotBehind ksc_formal_release/SlotOpening ksc_formal_release/SlotPhase ksc_formal_release/SlotWalk ksc_formal_release/SlotRetired ksc_formal_release/SlotsApart
timing: chformal -remove ksc_formal_release/WordRecords ksc_formal_release/StageRecords ksc_formal_release/TableStatus ksc_formal_release/SlotWordReady
timing_due: chformal -remove ksc_formal_release/WordRecords ksc_formal_release/StageRecords ksc_formal_release/TableStatus ksc_formal_release/SlotWordReady
timing_short: chformal -remove ksc_formal_release/WordRecords ksc_formal_release/StageRecords ksc_formal_release/TableStatus ksc_formal_release/SlotWordReady
timing_long: chformal -remove ksc_formal_release/WordRecords ksc_formal_release/StageRecords ksc_formal_release/TableStatus ksc_formal_release/SlotWordReady
timing_dense: chformal -remove ksc_formal_release/WordRecords ksc_formal_release/StageRecords ksc_formal_release/TableStatus ksc_formal_release/SlotWordReady
records: prep -top ksc_formal_release
timing: prep -top ksc_formal_release
timing_short: prep -top ksc_formal_release
timing_dense: prep -top ksc_formal_release
timing_long: prep -top ksc_formal_release
timing_due: prep -top ksc_formal_release
timebase: prep -top ksc_formal_timebase

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
rtl/common/ksc_fifo.sv
rtl/common/ksc_ram_1r1w.sv
rtl/common/ksc_cell_store.sv
rtl/rx/ksc_rx_release_pkg.sv
rtl/rx/ksc_rx_timebase.sv
rtl/rx/ksc_rx_release_table.sv
rtl/rx/ksc_rx_release_free.sv
rtl/rx/ksc_rx_release_sched.sv
rtl/rx/ksc_rx_release_port.sv
rtl/rx/ksc_rx_release.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/common/ksc_formal_choice.sv
dv/formal/common/ksc_formal_rounds.sv
dv/formal/release/ksc_formal_release.sv
dv/formal/release/ksc_formal_timebase.sv
