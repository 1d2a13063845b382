[tasks]
prove_test prove
prove_small prove
prove_large prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16
multiclock off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove_test: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=4 -I. mkb_pkg.sv mkb_acq.sv acq_props.sv formal_acq.sv --top formal_acq -G SWAP_HOLD=134 -G DD_SETTLE=11
prove_small: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=16 -I. mkb_pkg.sv mkb_acq.sv acq_props.sv formal_acq.sv --top formal_acq -G SWAP_HOLD=117 -G DD_SETTLE=34
prove_large: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=64 -I. mkb_pkg.sv mkb_acq.sv acq_props.sv formal_acq.sv --top formal_acq -G SWAP_HOLD=119 -G DD_SETTLE=133
cover: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=4 -I. mkb_pkg.sv mkb_acq.sv acq_props.sv formal_acq.sv --top formal_acq -G SWAP_HOLD=134 -G DD_SETTLE=11
prep -top formal_acq

[files]
../../rtl/common/mkb_assert.svh
../../rtl/pkg/mkb_pkg.sv
../../rtl/ctrl/mkb_acq.sv
acq_props.sv
formal_acq.sv
