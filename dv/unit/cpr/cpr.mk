# CPR unit testbench. Include from the top Makefile; CPR_LANES selects the build.
CPR_LANES ?= 4
CPR_BUILD ?= build/cpr_unit_$(CPR_LANES)
CPR_TB_DIR := dv/unit/cpr
CPR_SOURCES := $(filter rtl/pkg/% rtl/common/% rtl/cpr/%,$(shell cat rtl/mkb_common.f))
CPR_MODEL_SOURCES := dv/model/cpr_model.cpp dv/model/arith.cpp
CPR_VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) --assert -O3 -Wno-fatal \
	+define+MKB_LANES=$(CPR_LANES) -CFLAGS "-O2 -DMKB_LANES=$(CPR_LANES)" \
	+incdir+rtl/common --top-module tb_cpr
CPR_MODEL_CFLAGS := -CFLAGS "-I$(abspath dv/model)"

.PHONY: cpr-unit cpr-unit-full

$(CPR_BUILD)/Vtb_cpr: $(CPR_TB_DIR)/tb_cpr.sv $(CPR_TB_DIR)/tb_cpr.cpp $(CPR_SOURCES) \
		$(CPR_MODEL_SOURCES) dv/model/cpr_model.h dv/model/arith.h
	mkdir -p $(CPR_BUILD)
	verilator $(CPR_VERILATOR_FLAGS) --Mdir $(CPR_BUILD) $(CPR_SOURCES) \
		$(CPR_MODEL_CFLAGS) $(CPR_TB_DIR)/tb_cpr.sv $(CPR_TB_DIR)/tb_cpr.cpp \
		$(abspath $(CPR_MODEL_SOURCES))

cpr-unit: $(CPR_BUILD)/Vtb_cpr
	$(CPR_BUILD)/Vtb_cpr

cpr-unit-full: $(CPR_BUILD)/Vtb_cpr
	$(CPR_BUILD)/Vtb_cpr full
