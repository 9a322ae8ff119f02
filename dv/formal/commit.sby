[tasks]
bounded
switch
due
hold
pick

[options]
bounded: mode bmc
bounded: depth 44
switch: mode prove
due: mode prove
hold: mode prove
pick: mode prove

[engines]
bounded: smtbmc yices
switch: abc pdr
due: abc pdr
hold: abc pdr
pick: abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL --top ksc_formal_commit ksc_pkg.sv ksc_rx_timebase.sv ksc_rx_map.sv ksc_formal_reset.sv ksc_formal_commit.sv
hierarchy -top ksc_formal_commit
proc
switch: chformal -remove ksc_formal_commit/DueExact
due: chformal -remove ksc_formal_commit/RoundMatches ksc_formal_commit/PendingMatches ksc_formal_commit/NoLongHold ksc_formal_commit/DecisionMatches ksc_formal_commit/PickExact ksc_formal_commit/LoadExact ksc_formal_commit/VersionMatches ksc_formal_commit/Settled ksc_formal_commit/Reached
hold: chformal -remove ksc_formal_commit/RoundMatches ksc_formal_commit/DecisionMatches ksc_formal_commit/PickExact ksc_formal_commit/LoadExact ksc_formal_commit/DueExact ksc_formal_commit/VersionMatches ksc_formal_commit/Settled ksc_formal_commit/Reached
pick: chformal -remove ksc_formal_commit/RoundMatches ksc_formal_commit/PendingMatches ksc_formal_commit/NoLongHold ksc_formal_commit/DecisionMatches ksc_formal_commit/DueExact ksc_formal_commit/VersionMatches ksc_formal_commit/Settled
prep -top ksc_formal_commit

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
rtl/rx/ksc_rx_timebase.sv
rtl/rx/ksc_rx_map.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/commit/ksc_formal_commit.sv
