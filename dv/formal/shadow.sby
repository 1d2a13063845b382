[tasks]
prove_test prove
prove_small prove
prove_large prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12
multiclock off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove_test: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=4 -I. mkb_pkg.sv mkb_regs_pkg.sv mkb_regs_status.sv mkb_regs.sv apb_contract.sv shadow_props.sv formal_shadow.sv --top formal_shadow
prove_small: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=16 -I. mkb_pkg.sv mkb_regs_pkg.sv mkb_regs_status.sv mkb_regs.sv apb_contract.sv shadow_props.sv formal_shadow.sv --top formal_shadow
prove_large: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=64 -I. mkb_pkg.sv mkb_regs_pkg.sv mkb_regs_status.sv mkb_regs.sv apb_contract.sv shadow_props.sv formal_shadow.sv --top formal_shadow
cover: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=4 -I. mkb_pkg.sv mkb_regs_pkg.sv mkb_regs_status.sv mkb_regs.sv apb_contract.sv shadow_props.sv formal_shadow.sv --top formal_shadow
prep -top formal_shadow

[files]
../../rtl/common/mkb_assert.svh
../../rtl/pkg/mkb_pkg.sv
../../rtl/ctrl/mkb_regs_pkg.sv
../../rtl/ctrl/mkb_regs_status.sv
../../rtl/ctrl/mkb_regs.sv
apb_contract.sv
shadow_props.sv
formal_shadow.sv
