[tasks]
wait
route
fifo
switch

[options]
wait: mode prove
route: mode prove
fifo: mode prove
fifo: depth 3
switch: mode bmc
switch: depth 8

[engines]
wait: abc pdr
route: abc pdr
fifo: smtbmc yices
switch: abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL ksc_pkg.sv ksc_ram_1r1w.sv ksc_cell_store.sv ksc_rx_voq.sv ksc_rx_xbar.sv ksc_formal_reset.sv ksc_formal_choice.sv ksc_formal_credit.sv ksc_formal_voq_traffic.sv ksc_formal_tracker.sv ksc_formal_xbar.sv ksc_formal_voq.sv ksc_formal_switch.sv
wait: prep -top ksc_formal_xbar
wait: chformal -remove ksc_formal_xbar/RouteOnTime ksc_formal_xbar/RouteCarriesCell
route: prep -top ksc_formal_xbar
route: chformal -remove ksc_formal_xbar/WaitWithinSlots
fifo: prep -top ksc_formal_voq
switch: prep -top ksc_formal_switch

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
rtl/common/ksc_ram_1r1w.sv
rtl/common/ksc_cell_store.sv
rtl/rx/ksc_rx_voq.sv
rtl/rx/ksc_rx_xbar.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/common/ksc_formal_choice.sv
dv/formal/common/ksc_formal_credit.sv
dv/formal/common/ksc_formal_voq_traffic.sv
dv/formal/common/ksc_formal_tracker.sv
dv/formal/xbar/ksc_formal_xbar.sv
dv/formal/xbar/ksc_formal_voq.sv
dv/formal/xbar/ksc_formal_switch.sv
