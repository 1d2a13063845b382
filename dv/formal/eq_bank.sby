[tasks]
prove_test prove
prove_small prove
prove_large prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
multiclock off

[engines]
smtbmc bitwuzla

[script]
prove_test: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=4 -DMKB_NTAPS=15 -I. mkb_pkg.sv eq_fir_cut.sv mkb_mimo_eq.sv eq_bank_props.sv formal_eq_bank.sv --top formal_eq_bank
prove_small: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=16 -DMKB_NTAPS=9 -I. mkb_pkg.sv eq_fir_cut.sv mkb_mimo_eq.sv eq_bank_props.sv formal_eq_bank.sv --top formal_eq_bank
prove_large: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=64 -DMKB_NTAPS=15 -I. mkb_pkg.sv eq_fir_cut.sv mkb_mimo_eq.sv eq_bank_props.sv formal_eq_bank.sv --top formal_eq_bank
cover: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=4 -DMKB_NTAPS=15 -I. mkb_pkg.sv eq_fir_cut.sv mkb_mimo_eq.sv eq_bank_props.sv formal_eq_bank.sv --top formal_eq_bank
prep -top formal_eq_bank

[files]
../../rtl/common/mkb_assert.svh
../../rtl/pkg/mkb_pkg.sv
../../rtl/front/mkb_mimo_eq.sv
eq_fir_cut.sv
eq_bank_props.sv
formal_eq_bank.sv
