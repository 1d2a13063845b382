CPR_BUILD ?= $(BUILD_DIR)/cpr_unit_$(CPR_LANES)
include dv/unit/cpr/cpr.mk

TESTS :=

include dv/unit/arith/arith.mk
include dv/unit/gearbox/gearbox.mk
include dv/unit/eq_adapt/eq_adapt.mk
include dv/unit/frame/frame.mk

# models and float reference
TESTS += test-model
TESTS += test-float
TESTS += test-float-monitor

# unit testbenches
TESTS += test-cpr
test-cpr: cpr-unit

TESTS += test-ingress test-ingress-16 test-ingress-iq-acquire
.PHONY: test-ingress test-ingress-16 test-ingress-iq-acquire ingress-large
test-ingress:
	$(PYTHON) dv/unit/ingress/run_ingress.py --lanes 4 --pll-lag $(PLL_LAG) --build-jobs $(JOBS) --build $(BUILD_DIR)/unit_ingress

test-ingress-16:
	$(PYTHON) dv/unit/ingress/run_ingress.py --lanes 16 --pll-lag $(PLL_LAG) --build-jobs $(JOBS) --build $(BUILD_DIR)/unit_ingress

# I/Q imbalance removed by the acquisition step at the reset values, 4 lanes
test-ingress-iq-acquire:
	$(PYTHON) dv/unit/ingress/run_ingress.py --lanes 4 --iq-acquire --pll-lag $(PLL_LAG) --build-jobs $(JOBS) --build $(BUILD_DIR)/unit_ingress_iq

# the same at 64 lanes, outside CI
ingress-large:
	$(PYTHON) dv/unit/ingress/run_ingress.py --lanes 64 --pll-lag $(PLL_LAG) --build-jobs $(JOBS) --build $(BUILD_DIR)/unit_ingress

# clock offset sweep and acquisition times of the timing loop on every build, outside CI; each
# build runs to its end and the target fails if any build missed a limit. PLL_LAG applies to
# these and to the ingress targets.
TED_BUILDS := 4 16 64
PLL_LAG ?= 0

.PHONY: ted-pull-in
ted-pull-in:
	@failed=0; for lanes in $(TED_BUILDS); do \
	  $(PYTHON) dv/unit/ingress/run_ingress.py --pull-in --lanes $$lanes --jobs $(JOBS) \
	    --pll-lag $(PLL_LAG) --build $(BUILD_DIR)/unit_ingress || failed=1; \
	done; exit $$failed

.PHONY: ted-acquire
ted-acquire:
	@failed=0; for lanes in $(TED_BUILDS); do \
	  $(PYTHON) dv/unit/ingress/run_ingress.py --acquire --lanes $$lanes --jobs $(JOBS) \
	    --pll-lag $(PLL_LAG) --build $(BUILD_DIR)/unit_ingress || failed=1; \
	done; exit $$failed

# strobe jitter of 16-QAM against the carrier offset on every build, outside CI
.PHONY: ted-offset-jitter
ted-offset-jitter:
	@failed=0; for lanes in $(TED_BUILDS); do \
	  $(PYTHON) dv/unit/ingress/run_ingress.py --offset-jitter --lanes $$lanes --jobs $(JOBS) \
	    --pll-lag $(PLL_LAG) --build $(BUILD_DIR)/unit_ingress || failed=1; \
	done; exit $$failed

# top level, one shared model built ahead of the run
TESTS += $(addprefix test-top-,$(TOP_TESTS))

TESTS += test-regs
test-regs_TOP := tb_regs
test-regs_F := rtl/mkb_test.f
test-regs_SRC := dv/unit/regs/tb_regs.sv
test-regs_FLAGS := --timing

TESTS += test-ted-lock
test-ted-lock_TOP := tb_ted_lock
test-ted-lock_F := rtl/mkb_test.f
test-ted-lock_SRC := dv/unit/ingress/tb_ted_lock.sv
test-ted-lock_FLAGS := --timing

TESTS += test-acq
test-acq_TOP := tb_acq
test-acq_F := rtl/mkb_test.f
test-acq_SRC := dv/unit/acq/tb_acq.sv
test-acq_FLAGS := --timing

# the proof properties of the equalizer banks, shadowed settings, capture
# read-back and acquisition timeouts as concurrent assertions on random traffic
TESTS += test-control-props
test-control-props_TOP := tb_control_props
test-control-props_SRC := \
	rtl/pkg/mkb_pkg.sv \
	rtl/ctrl/mkb_regs_pkg.sv \
	rtl/front/mkb_adder_tree.sv \
	rtl/front/mkb_eq_fir.sv \
	rtl/front/mkb_mimo_eq.sv \
	rtl/ctrl/mkb_acq.sv \
	rtl/common/mkb_ram_sp.sv \
	rtl/ctrl/mkb_capture.sv \
	rtl/ctrl/mkb_regs_status.sv \
	rtl/ctrl/mkb_regs.sv \
	dv/formal/apb_contract.sv \
	dv/formal/eq_bank_props.sv \
	dv/formal/shadow_props.sv \
	dv/formal/capture_props.sv \
	dv/formal/acq_props.sv \
	dv/formal/tb_control_props.sv
test-control-props_DEFINES := MKB_LANES=4 MKB_NTAPS=15
test-control-props_FLAGS := +incdir+rtl/common
test-control-props_ARGS = +seed=$(SEED)

TESTS += test-monitor
test-monitor_TOP := tb_monitor
test-monitor_F := rtl/mkb_test.f
test-monitor_SRC := dv/unit/monitor/tb_monitor.sv
test-monitor_FLAGS := --timing

# the same at the large build, outside CI
TESTS_FULL += test-monitor-large
test-monitor-large_TOP := tb_monitor
test-monitor-large_F := rtl/mkb_large.f
test-monitor-large_SRC := dv/unit/monitor/tb_monitor.sv
test-monitor-large_FLAGS := --timing
