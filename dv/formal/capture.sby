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
prove_test: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=4 -I. mkb_pkg.sv mkb_regs_pkg.sv mkb_regs_status.sv mkb_regs.sv mkb_ram_sp.sv mkb_capture.sv apb_contract.sv capture_props.sv formal_capture.sv --top formal_capture
prove_small: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=16 -I. mkb_pkg.sv mkb_regs_pkg.sv mkb_regs_status.sv mkb_regs.sv mkb_ram_sp.sv mkb_capture.sv apb_contract.sv capture_props.sv formal_capture.sv --top formal_capture
prove_large: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=64 -I. mkb_pkg.sv mkb_regs_pkg.sv mkb_regs_status.sv mkb_regs.sv mkb_ram_sp.sv mkb_capture.sv apb_contract.sv capture_props.sv formal_capture.sv --top formal_capture
cover: read_slang -DFORMAL -DMKB_FORMAL -DMKB_LANES=4 -I. mkb_pkg.sv mkb_regs_pkg.sv mkb_regs_status.sv mkb_regs.sv mkb_ram_sp.sv mkb_capture.sv apb_contract.sv capture_props.sv formal_capture.sv --top formal_capture
prep -top formal_capture

[files]
../../rtl/common/mkb_assert.svh
../../rtl/pkg/mkb_pkg.sv
../../rtl/ctrl/mkb_regs_pkg.sv
../../rtl/ctrl/mkb_regs_status.sv
../../rtl/ctrl/mkb_regs.sv
../../rtl/common/mkb_ram_sp.sv
../../rtl/ctrl/mkb_capture.sv
apb_contract.sv
capture_props.sv
formal_capture.sv
