[tasks]
queue
inputs
reservation
records
final

[options]
mode prove
reservation: depth 2
records: depth 3
final: depth 3

[engines]
queue: abc pdr
inputs: abc pdr
reservation: smtbmc yices
records: smtbmc yices
final: smtbmc yices

[script]
queue: read_slang -D SYNTHESIS -D FORMAL -G DECODE_WIDTH=4 --top ksc_formal_pack ksc_pkg.sv ksc_fifo.sv ksc_rx_recon_pkg.sv ksc_rx_recon_pack.sv ksc_formal_reset.sv ksc_formal_pack.sv
inputs: read_slang -D SYNTHESIS -D FORMAL -G DECODE_WIDTH=4 --top ksc_formal_pack ksc_pkg.sv ksc_fifo.sv ksc_rx_recon_pkg.sv ksc_rx_recon_pack.sv ksc_formal_reset.sv ksc_formal_pack.sv
reservation: read_slang -D SYNTHESIS -D FORMAL -G DECODE_WIDTH=4 -G INDUCTION=1 --top ksc_formal_pack ksc_pkg.sv ksc_fifo.sv ksc_rx_recon_pkg.sv ksc_rx_recon_pack.sv ksc_formal_reset.sv ksc_formal_pack.sv
records: read_slang -D SYNTHESIS -D FORMAL -G DECODE_WIDTH=4 -G INDUCTION=1 -G RECORDS=1 --top ksc_formal_pack ksc_pkg.sv ksc_fifo.sv ksc_rx_recon_pkg.sv ksc_rx_recon_pack.sv ksc_formal_reset.sv ksc_formal_pack.sv
final: read_slang -D SYNTHESIS -D FORMAL -G DECODE_WIDTH=4 -G INDUCTION=1 -G FINAL=1 --top ksc_formal_pack ksc_pkg.sv ksc_fifo.sv ksc_rx_recon_pkg.sv ksc_rx_recon_pack.sv ksc_formal_reset.sv ksc_formal_pack.sv
prep -top ksc_formal_pack
queue: chformal -remove ksc_formal_pack/CloseHasContext ksc_formal_pack/StatusHasNoRecords ksc_formal_pack/RecordsHaveContext ksc_formal_pack/StatusNotOpen ksc_formal_pack/WithinReservation
inputs: chformal -remove ksc_formal_pack/QueueFits ksc_formal_pack/QueueHoldsOneCell ksc_formal_pack/WithinReservation
reservation: chformal -remove ksc_formal_pack/QueueFits ksc_formal_pack/QueueHoldsOneCell ksc_formal_pack/CloseHasContext ksc_formal_pack/StatusHasNoRecords ksc_formal_pack/RecordsHaveContext ksc_formal_pack/StatusNotOpen
records: chformal -assert2assume ksc_formal_pack/QueueFits ksc_formal_pack/QueueHoldsOneCell
records: memory_map -rom-only
final: chformal -assert2assume ksc_formal_pack/QueueFits ksc_formal_pack/QueueHoldsOneCell ksc_formal_pack/CloseHasContext ksc_formal_pack/StatusHasNoRecords ksc_formal_pack/RecordsHaveContext ksc_formal_pack/StatusNotOpen

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
rtl/common/ksc_fifo.sv
rtl/rx/ksc_rx_recon_pkg.sv
rtl/rx/ksc_rx_recon_pack.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/pack/ksc_formal_pack.sv
