[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
multiclock off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=4 -I. mkb_pkg.sv mkb_skid.sv skid_props.sv formal_skid.sv --top formal_skid
prep -top formal_skid

[files]
../../rtl/common/mkb_assert.svh
../../rtl/pkg/mkb_pkg.sv
../../rtl/back/mkb_skid.sv
skid_props.sv
formal_skid.sv
