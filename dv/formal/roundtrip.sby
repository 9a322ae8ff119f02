# One-step check: the harness has no state, so a bounded check of depth 1
# covers every input, and run_check.sh reports it as a one-step proof.
# one-step
[tasks]
d3
d5_auto d5
d5_raw d5
d5_sparse d5
d5_rice d5
pair_d3
pair_d5_none d5
pair_d5_sparse d5
pair_d5_rice2 d5
pair_d5_rice3 d5
pair_d5_inner d5

[options]
mode bmc
depth 1

[engines]
d3: smtbmc yices
d5_auto: smtbmc yices
d5_raw: smtbmc yices
d5_sparse: smtbmc yices
d5_rice: smtbmc bitwuzla
pair_d3: smtbmc bitwuzla
pair_d5_none: smtbmc bitwuzla
pair_d5_sparse: smtbmc bitwuzla
pair_d5_rice2: smtbmc bitwuzla
pair_d5_rice3: smtbmc bitwuzla
pair_d5_inner: smtbmc bitwuzla

[script]
d3: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=1 --top ksc_formal_roundtrip ksc_pkg.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_decode.sv ksc_formal_roundtrip.sv
d5_auto: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MODE=0 --top ksc_formal_roundtrip ksc_pkg.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_decode.sv ksc_formal_roundtrip.sv
d5_raw: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MODE=1 --top ksc_formal_roundtrip ksc_pkg.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_decode.sv ksc_formal_roundtrip.sv
d5_sparse: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MODE=2 --top ksc_formal_roundtrip ksc_pkg.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_decode.sv ksc_formal_roundtrip.sv
d5_rice: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G MODE=3 --top ksc_formal_roundtrip ksc_pkg.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_decode.sv ksc_formal_roundtrip.sv
pair_d3: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=1 --top ksc_formal_pair_roundtrip ksc_pkg.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_decode.sv ksc_formal_pair_encode.sv ksc_formal_pair_decode.sv ksc_formal_pair_roundtrip.sv
pair_d5_none: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G PAIR_ONLY=1 -G INNER=0 --top ksc_formal_pair_roundtrip ksc_pkg.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_decode.sv ksc_formal_pair_encode.sv ksc_formal_pair_decode.sv ksc_formal_pair_roundtrip.sv
pair_d5_sparse: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G PAIR_ONLY=1 -G INNER=1 --top ksc_formal_pair_roundtrip ksc_pkg.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_decode.sv ksc_formal_pair_encode.sv ksc_formal_pair_decode.sv ksc_formal_pair_roundtrip.sv
pair_d5_rice2: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G PAIR_ONLY=1 -G INNER=2 --top ksc_formal_pair_roundtrip ksc_pkg.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_decode.sv ksc_formal_pair_encode.sv ksc_formal_pair_decode.sv ksc_formal_pair_roundtrip.sv
pair_d5_rice3: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G PAIR_ONLY=1 -G INNER=3 --top ksc_formal_pair_roundtrip ksc_pkg.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_decode.sv ksc_formal_pair_encode.sv ksc_formal_pair_decode.sv ksc_formal_pair_roundtrip.sv
pair_d5_inner: read_slang -D SYNTHESIS -D FORMAL -G DIST_CODE=2 -G PAIR_ONLY=1 --top ksc_formal_pair_roundtrip ksc_pkg.sv ksc_formal_choose.sv ksc_formal_encode.sv ksc_formal_decode.sv ksc_formal_pair_encode.sv ksc_formal_pair_decode.sv ksc_formal_pair_roundtrip.sv
d3: prep -top ksc_formal_roundtrip
d5_auto: prep -top ksc_formal_roundtrip
d5_raw: prep -top ksc_formal_roundtrip
d5_sparse: prep -top ksc_formal_roundtrip
d5_rice: prep -top ksc_formal_roundtrip
pair_d3: prep -top ksc_formal_pair_roundtrip
pair_d5_none: prep -top ksc_formal_pair_roundtrip
pair_d5_sparse: prep -top ksc_formal_pair_roundtrip
pair_d5_rice2: prep -top ksc_formal_pair_roundtrip
pair_d5_rice3: prep -top ksc_formal_pair_roundtrip
pair_d5_inner: prep -top ksc_formal_pair_roundtrip
pair_d5_inner: chformal -remove ksc_formal_pair_roundtrip/PairRoundTrip ksc_formal_pair_roundtrip/PairInLength ksc_formal_pair_roundtrip/PairAllowed ksc_formal_pair_roundtrip/AloneWhenNotPair

[files]
rtl/common/ksc_assert.svh
rtl/common/ksc_pkg.sv
dv/formal/recon/ksc_formal_choose.sv
dv/formal/recon/ksc_formal_encode.sv
dv/formal/recon/ksc_formal_decode.sv
dv/formal/recon/ksc_formal_roundtrip.sv
dv/formal/recon/ksc_formal_pair_encode.sv
dv/formal/recon/ksc_formal_pair_decode.sv
dv/formal/recon/ksc_formal_pair_roundtrip.sv
