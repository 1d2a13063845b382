[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24
multiclock off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=4 -I. mkb_pkg.sv compact_cut.sv mkb_gearbox.sv payload_source.sv compact_contract.sv gearbox_props.sv formal_output_stage.sv --top formal_output_stage
cover: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=4 -I. mkb_pkg.sv compact_cut.sv mkb_gearbox.sv payload_source.sv compact_contract.sv gearbox_props.sv formal_output_stage.sv --top formal_output_stage -G PAYLOAD_SYMBOLS=16
prep -top formal_output_stage

[files]
../../rtl/common/mkb_assert.svh
../../rtl/pkg/mkb_pkg.sv
../../rtl/back/mkb_gearbox.sv
compact_cut.sv
payload_source.sv
compact_contract.sv
gearbox_props.sv
formal_output_stage.sv
