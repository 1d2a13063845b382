# gearbox and skid buffer against the behavioural model, at four and sixteen lanes

GEARBOX_SRC := \
	rtl/pkg/mkb_pkg.sv \
	rtl/back/mkb_gearbox_compact.sv \
	rtl/back/mkb_gearbox.sv \
	rtl/back/mkb_skid.sv \
	dv/unit/gearbox/gearbox_model_pkg.sv \
	dv/unit/gearbox/tb_gearbox.sv

TESTS += test-gearbox test-gearbox-16
test-gearbox_TOP := tb_gearbox
test-gearbox_SRC := $(GEARBOX_SRC)
test-gearbox_DEFINES := MKB_LANES=4
test-gearbox_FLAGS := +incdir+rtl/common
test-gearbox_ARGS = +seed=$(SEED)

test-gearbox-16_TOP := tb_gearbox
test-gearbox-16_SRC := $(GEARBOX_SRC)
test-gearbox-16_DEFINES := MKB_LANES=16
test-gearbox-16_FLAGS := +incdir+rtl/common
test-gearbox-16_ARGS = +seed=$(SEED)

# the proof properties as concurrent assertions on random traffic
TESTS += test-gearbox-props
test-gearbox-props_TOP := tb_output_props
test-gearbox-props_SRC := \
	rtl/pkg/mkb_pkg.sv \
	rtl/back/mkb_gearbox_compact.sv \
	rtl/back/mkb_gearbox.sv \
	rtl/back/mkb_skid.sv \
	dv/formal/payload_source.sv \
	dv/formal/compact_contract.sv \
	dv/formal/gearbox_props.sv \
	dv/formal/skid_props.sv \
	dv/formal/tb_output_props.sv
test-gearbox-props_DEFINES := MKB_LANES=4
test-gearbox-props_FLAGS := +incdir+rtl/common
test-gearbox-props_ARGS = +seed=$(SEED)
