[tasks]
extract_l0
extract_l1
extract_l2
extract_l3
extract_l4
extract_l5
extract_l6
extract_l7
select
select_pair
size_d3
pack
size_d5_alone
size_d5_pair
emit_d3
emit_pair_d3
emit_d5
emit_pair_d5
gate

[options]
mode prove
extract_l0: depth 2
extract_l1: depth 2
extract_l2: depth 2
extract_l3: depth 2
extract_l4: depth 2
extract_l5: depth 2
extract_l6: depth 2
extract_l7: depth 2
select: depth 2
select_pair: depth 2
size_d3: depth 10
size_d5_alone: depth 10
size_d5_pair: depth 10
pack: depth 3
emit_d3: depth 3
emit_pair_d3: depth 3
emit_d5: depth 3
emit_pair_d5: depth 3
gate: depth 3

[engines]
smtbmc bitwuzla

[script]
extract_l0: read_slang -D SYNTHESIS -D FORMAL -G LANE=0 --top ksc_formal_extract ksc_pkg.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_formal_reset.sv ksc_formal_extract.sv
extract_l1: read_slang -D SYNTHESIS -D FORMAL -G LANE=1 --top ksc_formal_extract ksc_pkg.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_formal_reset.sv ksc_formal_extract.sv
extract_l2: read_slang -D SYNTHESIS -D FORMAL -G LANE=2 --top ksc_formal_extract ksc_pkg.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_formal_reset.sv ksc_formal_extract.sv
extract_l3: read_slang -D SYNTHESIS -D FORMAL -G LANE=3 --top ksc_formal_extract ksc_pkg.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_formal_reset.sv ksc_formal_extract.sv
extract_l4: read_slang -D SYNTHESIS -D FORMAL -G LANE=4 --top ksc_formal_extract ksc_pkg.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_formal_reset.sv ksc_formal_extract.sv
extract_l5: read_slang -D SYNTHESIS -D FORMAL -G LANE=5 --top ksc_formal_extract ksc_pkg.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_formal_reset.sv ksc_formal_extract.sv
extract_l6: read_slang -D SYNTHESIS -D FORMAL -G LANE=6 --top ksc_formal_extract ksc_pkg.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_formal_reset.sv ksc_formal_extract.sv
extract_l7: read_slang -D SYNTHESIS -D FORMAL -G LANE=7 --top ksc_formal_extract ksc_pkg.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_formal_reset.sv ksc_formal_extract.sv
extract_l0: prep -top ksc_formal_extract
extract_l1: prep -top ksc_formal_extract
extract_l2: prep -top ksc_formal_extract
extract_l3: prep -top ksc_formal_extract
extract_l4: prep -top ksc_formal_extract
extract_l5: prep -top ksc_formal_extract
extract_l6: prep -top ksc_formal_extract
extract_l7: prep -top ksc_formal_extract
select: read_slang -D SYNTHESIS -D FORMAL --top ksc_formal_select ksc_pkg.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_formal_reset.sv ksc_formal_choose.sv ksc_formal_select.sv
select: hierarchy -top ksc_formal_select
select: proc
select: cutpoint w:u_size.total_valid_q w:u_size.total_round_q w:u_size.total_sparse_q w:u_size.total_rice_q
select: prep -top ksc_formal_select
select_pair: read_slang -D SYNTHESIS -D FORMAL -G PAIR_FREE=1 --top ksc_formal_select ksc_pkg.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_formal_reset.sv ksc_formal_choose.sv ksc_formal_select.sv
select_pair: hierarchy -top ksc_formal_select
select_pair: proc
select_pair: cutpoint w:u_size.total_valid_q w:u_size.total_round_q w:u_size.total_sparse_q w:u_size.total_rice_q w:u_size.total_new_sparse_q w:u_size.total_new_rice_q w:u_size.total_mask_q
select_pair: prep -top ksc_formal_select
size_d3: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=1 --top ksc_formal_size ksc_pkg.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_formal_reset.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_size.sv
size_d5_alone: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G TOTALS=1 --top ksc_formal_size ksc_pkg.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_formal_reset.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_size.sv
size_d5_pair: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G TOTALS=2 --top ksc_formal_size ksc_pkg.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_formal_reset.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_size.sv
size_d3: hierarchy -top ksc_formal_size
size_d5_alone: hierarchy -top ksc_formal_size
size_d5_pair: hierarchy -top ksc_formal_size
size_d3: proc
size_d5_alone: proc
size_d5_pair: proc
size_d3: cutpoint w:u_size.used_q w:u_size.rounds_q w:u_size.wptr_q
size_d5_alone: cutpoint w:u_size.used_q w:u_size.rounds_q w:u_size.wptr_q
size_d5_pair: cutpoint w:u_size.used_q w:u_size.rounds_q w:u_size.wptr_q
size_d3: prep -top ksc_formal_size
size_d5_alone: prep -top ksc_formal_size
size_d5_pair: prep -top ksc_formal_size
pack: read_slang -D SYNTHESIS -D FORMAL --top ksc_formal_coder_pack ksc_pkg.sv ksc_tx_coder_pkg.sv ksc_tx_coder_pack.sv ksc_formal_reset.sv ksc_formal_coder_pack.sv
pack: prep -top ksc_formal_coder_pack
emit_d3: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=1 -G INDUCTION=1 --top ksc_formal_emit ksc_pkg.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_formal_reset.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_emit.sv
emit_d3: hierarchy -top ksc_formal_emit
emit_d3: proc
emit_d3: cutpoint w:u_coder.round_valid w:u_coder.round w:u_coder.store_rdata w:u_coder.prev_rdata w:u_coder.mask_rdata w:u_coder.pack_ready
emit_d3: prep -top ksc_formal_emit
emit_pair_d3: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=1 -G PAIR=1 -G INDUCTION=1 --top ksc_formal_emit ksc_pkg.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_formal_reset.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_emit.sv
emit_pair_d3: hierarchy -top ksc_formal_emit
emit_pair_d3: proc
emit_pair_d3: cutpoint w:u_coder.round_valid w:u_coder.round w:u_coder.store_rdata w:u_coder.prev_rdata w:u_coder.mask_rdata w:u_coder.pack_ready
emit_pair_d3: prep -top ksc_formal_emit
emit_d5: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G INDUCTION=1 --top ksc_formal_emit ksc_pkg.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_formal_reset.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_emit.sv
emit_d5: hierarchy -top ksc_formal_emit
emit_d5: proc
emit_d5: cutpoint w:u_coder.round_valid w:u_coder.round w:u_coder.store_rdata w:u_coder.prev_rdata w:u_coder.mask_rdata w:u_coder.pack_ready
emit_d5: prep -top ksc_formal_emit
emit_pair_d5: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G PAIR=1 -G INDUCTION=1 --top ksc_formal_emit ksc_pkg.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_formal_reset.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_emit.sv
emit_pair_d5: hierarchy -top ksc_formal_emit
emit_pair_d5: proc
emit_pair_d5: cutpoint w:u_coder.round_valid w:u_coder.round w:u_coder.store_rdata w:u_coder.prev_rdata w:u_coder.mask_rdata w:u_coder.pack_ready
emit_pair_d5: prep -top ksc_formal_emit
gate: read_slang -D SYNTHESIS -D FORMAL --top ksc_formal_gate ksc_pkg.sv ksc_ram_1r1w.sv ksc_tx_coder_pkg.sv ksc_tx_coder_extract.sv ksc_tx_coder_mask.sv ksc_tx_coder_size.sv ksc_tx_coder_emit.sv ksc_tx_coder_pack.sv ksc_tx_coder.sv ksc_formal_reset.sv ksc_formal_gate.sv
gate: hierarchy -top ksc_formal_gate
gate: proc
gate: cutpoint w:u_coder.word_valid w:u_coder.word
gate: prep -top ksc_formal_gate
memory_map -rom-only
opt_clean

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
rtl/common/ksc_ram_1r1w.sv
rtl/tx/ksc_tx_coder_pkg.sv
rtl/tx/ksc_tx_coder_extract.sv
rtl/tx/ksc_tx_coder_mask.sv
rtl/tx/ksc_tx_coder_size.sv
rtl/tx/ksc_tx_coder_pack.sv
rtl/tx/ksc_tx_coder_emit.sv
rtl/tx/ksc_tx_coder.sv
dv/formal/common/ksc_formal_reset.sv
dv/formal/recon/ksc_formal_choose.sv
dv/formal/recon/ksc_formal_encode.sv
dv/formal/coder/ksc_formal_extract.sv
dv/formal/coder/ksc_formal_select.sv
dv/formal/coder/ksc_formal_size.sv
dv/formal/coder/ksc_formal_coder_pack.sv
dv/formal/coder/ksc_formal_emit.sv
dv/formal/coder/ksc_formal_gate.sv
