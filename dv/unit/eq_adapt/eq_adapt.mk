# unit tests of the equalizer adaptation

EQ_ADAPT_DIR := dv/unit/eq_adapt
EQ_ADAPT_RTL := \
	rtl/pkg/mkb_pkg.sv \
	rtl/common/mkb_ram_1r1w.sv \
	rtl/common/mkb_phasor_table_pkg.sv \
	rtl/common/mkb_phasor_rom.sv \
	rtl/common/mkb_cordic_atan_pkg.sv \
	rtl/common/mkb_cordic.sv \
	rtl/front/mkb_adder_tree.sv \
	rtl/front/mkb_eq_fir.sv \
	rtl/front/mkb_mimo_eq.sv \
	rtl/front/mkb_eq_adapt_pkg.sv \
	rtl/front/mkb_eq_adapt_error.sv \
	rtl/front/mkb_eq_delay_line.sv \
	rtl/front/mkb_eq_adapt_grad.sv \
	rtl/front/mkb_eq_adapt_update.sv \
	rtl/front/mkb_eq_adapt_power.sv \
	rtl/front/mkb_eq_adapt_dd.sv \
	rtl/front/mkb_eq_guard.sv \
	rtl/front/mkb_eq_seed.sv \
	rtl/front/mkb_eq_adapt.sv
EQ_ADAPT_HEADERS := $(wildcard $(EQ_ADAPT_DIR)/*.h) dv/model/eq_params.h dv/model/eq_adapt_model.h dv/model/mimo_eq_model.h \
	dv/model/arith.h

# build parameters for the harness, matching the defines of each build
eq_adapt_cflags = -CFLAGS "-DMKB_LANES=$(1) -DMKB_NTAPS=$(2) -DMKB_GRAD_LANES=$(3) \
	-I$(abspath $(EQ_ADAPT_DIR)) -I$(abspath dv/model)"

# bit-exact against the reference model, test build
TESTS += test-eq-adapt
test-eq-adapt_TOP := mkb_eq_adapt
test-eq-adapt_SRC := $(EQ_ADAPT_RTL) $(EQ_ADAPT_DIR)/tb_eq_adapt.cpp dv/model/arith.cpp
test-eq-adapt_DEFINES := MKB_LANES=4 MKB_NTAPS=15 MKB_GRAD_LANES=4
test-eq-adapt_FLAGS := +incdir+rtl/common $(call eq_adapt_cflags,4,15,4)
test-eq-adapt_ARGS := +cycles=200000

# bit-exact against the reference model, small and large builds (outside CI)
TESTS_FULL += test-eq-adapt-small test-eq-adapt-large
test-eq-adapt-small_TOP := mkb_eq_adapt
test-eq-adapt-small_SRC := $(test-eq-adapt_SRC)
test-eq-adapt-small_DEFINES := MKB_LANES=16 MKB_NTAPS=9 MKB_GRAD_LANES=16
test-eq-adapt-small_FLAGS := +incdir+rtl/common $(call eq_adapt_cflags,16,9,16)
test-eq-adapt-small_ARGS := +cycles=100000 +cpr_delay=99
test-eq-adapt-large_TOP := mkb_eq_adapt
test-eq-adapt-large_SRC := $(test-eq-adapt_SRC)
test-eq-adapt-large_DEFINES := MKB_LANES=64 MKB_NTAPS=15 MKB_GRAD_LANES=16
test-eq-adapt-large_FLAGS := +incdir+rtl/common $(call eq_adapt_cflags,64,15,16)
test-eq-adapt-large_ARGS := +cycles=50000 +cpr_delay=107

# equalizer and adaptation in a loop: equalizer bit-exact, CMA convergence
TESTS += test-eq-loop
test-eq-loop_TOP := tb_eq_loop
test-eq-loop_SRC := $(EQ_ADAPT_RTL) $(EQ_ADAPT_DIR)/tb_eq_loop.sv $(EQ_ADAPT_DIR)/tb_eq_loop.cpp \
	dv/model/arith.cpp
test-eq-loop_DEFINES := MKB_LANES=4 MKB_NTAPS=15 MKB_GRAD_LANES=4
test-eq-loop_FLAGS := +incdir+rtl/common $(call eq_adapt_cflags,4,15,4)
