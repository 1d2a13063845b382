# unit check of mkb_cordic and mkb_phasor_rom

TESTS += test-arith
test-arith_TOP := tb_arith
test-arith_SRC := \
	rtl/pkg/mkb_pkg.sv \
	rtl/common/mkb_cordic_atan_pkg.sv \
	rtl/common/mkb_phasor_table_pkg.sv \
	rtl/common/mkb_cordic.sv \
	rtl/common/mkb_phasor_rom.sv \
	dv/unit/arith/tb_arith.sv \
	dv/unit/arith/tb_arith.cpp
test-arith_FLAGS := +incdir+rtl/common
test-arith_DEPS := arith-tables-check

# the committed tables must match their generator
.PHONY: arith-tables-check
arith-tables-check:
	mkdir -p $(BUILD_DIR)/arith-tables
	$(PYTHON) rtl/common/gen_arith_tables.py $(BUILD_DIR)/arith-tables
	diff $(BUILD_DIR)/arith-tables/mkb_cordic_atan_pkg.sv rtl/common/mkb_cordic_atan_pkg.sv
	diff $(BUILD_DIR)/arith-tables/mkb_phasor_table_pkg.sv rtl/common/mkb_phasor_table_pkg.sv
