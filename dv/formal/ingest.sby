[tasks]
queue
words
version

[options]
queue: mode prove
words: mode prove
words: depth 2
version: mode prove

[engines]
queue: abc pdr
words: smtbmc yices
version: abc pdr

[script]
queue: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module ksc_ram_1r1w --top ksc_formal_ingest ksc_pkg.sv ksc_ram_1r1w.sv ksc_tx_ingest_history.sv ksc_tx_ingest.sv ksc_formal_reset.sv ksc_formal_ingest.sv
words: read_slang -D SYNTHESIS -D FORMAL -G INDUCTION=1 --blackboxed-module ksc_ram_1r1w --top ksc_formal_ingest ksc_pkg.sv ksc_ram_1r1w.sv ksc_tx_ingest_history.sv ksc_tx_ingest.sv ksc_formal_reset.sv ksc_formal_ingest.sv
version: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module ksc_ram_1r1w --top ksc_formal_ingest ksc_pkg.sv ksc_ram_1r1w.sv ksc_tx_ingest_history.sv ksc_tx_ingest.sv ksc_formal_reset.sv ksc_formal_ingest.sv
cutpoint -blackbox
hierarchy -top ksc_formal_ingest
proc
queue: chformal -remove ksc_formal_ingest/EventHeld ksc_formal_ingest/WordOpensRound ksc_formal_ingest/WordInOpenRound ksc_formal_ingest/VersionExact ksc_formal_ingest/QueuePointers ksc_formal_ingest/WordChain
queue: cutpoint w:u_ingest.out_word w:u_ingest.out_close_word_q
words: chformal -remove ksc_formal_ingest/VersionExact
words: chformal -assert2assume ksc_formal_ingest/QueueNoOverflow
version: chformal -remove ksc_formal_ingest/QueueNoOverflow ksc_formal_ingest/EventHeld ksc_formal_ingest/WordOpensRound ksc_formal_ingest/WordInOpenRound ksc_formal_ingest/QueuePointers ksc_formal_ingest/WordChain
version: cutpoint w:u_ingest.stall_q
prep -top ksc_formal_ingest

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
rtl/common/ksc_ram_1r1w.sv
rtl/tx/ksc_tx_ingest_history.sv
rtl/tx/ksc_tx_ingest.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/ingest/ksc_formal_ingest.sv
