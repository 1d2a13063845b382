# frame and slip units against their cycle model and the channel's truth

FRAME_SRC := \
	rtl/pkg/mkb_pkg.sv \
	rtl/back/mkb_frame_pkg.sv \
	rtl/back/mkb_popcount.sv \
	rtl/back/mkb_frame_correlator.sv \
	rtl/back/mkb_frame.sv \
	rtl/back/mkb_slip.sv \
	dv/unit/frame/tb_frame_slip.sv \
	dv/unit/frame/tb_frame_slip.cpp

TESTS += test-frame
test-frame_TOP := tb_frame_slip
test-frame_SRC := $(FRAME_SRC)
test-frame_FLAGS := +incdir+rtl/common
test-frame_DEPS := prbs-seeds-check

# the committed seeds must be the ones their generator chooses
.PHONY: prbs-seeds-check
prbs-seeds-check:
	$(PYTHON) rtl/back/gen_prbs_seeds.py --check rtl/back/mkb_frame_pkg.sv

# small and large builds, outside CI. At 64 lanes gcc needs split functions
# and -O1 to finish in minutes.
FRAME_LANES_small := 16
FRAME_LANES_large := 64

.PHONY: test-frame-builds test-frame-small test-frame-large
test-frame-builds: test-frame-small test-frame-large

test-frame-small test-frame-large: test-frame-%:
	@mkdir -p $(BUILD_DIR)/test-frame-$*
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) --cc --exe --build --top-module tb_frame_slip \
	  --Mdir $(BUILD_DIR)/test-frame-$* -o test-frame-$* +incdir+rtl/common \
	  +define+MKB_LANES=$(FRAME_LANES_$*) --output-split-cfuncs 200 --output-split 20000 \
	  -CFLAGS -O1 -CFLAGS -DMKB_LANES=$(FRAME_LANES_$*) \
	  $(filter %.sv,$(FRAME_SRC)) $(abspath $(filter %.cpp,$(FRAME_SRC)))
	$(BUILD_DIR)/test-frame-$*/test-frame-$* $(VERILATOR_RUN_FLAGS)
