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
read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=4 -I. mkb_pkg.sv mkb_gearbox_compact.sv payload_source.sv compact_contract.sv formal_compact.sv --top formal_compact
prep -top formal_compact

[files]
../../rtl/common/mkb_assert.svh
../../rtl/pkg/mkb_pkg.sv
../../rtl/back/mkb_gearbox_compact.sv
payload_source.sv
compact_contract.sv
formal_compact.sv
