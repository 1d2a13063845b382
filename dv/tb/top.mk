# top-level C++ testbench, one model shared by every top-level test

BUILD_DIR ?= build
SEED ?= 1
JOBS ?= 4
VERILATOR ?= verilator
VERILATOR_OPT ?= -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2 OPT_SLOW=-O0" \
  --output-split 5000 --output-split-cfuncs 2000
VERILATOR_TEST_FLAGS ?= -Wall -Wno-fatal --assert --x-assign unique --x-initial unique \
  $(VERILATOR_OPT) -j $(JOBS)
VERILATOR_RUN_FLAGS ?= +verilator+rand+reset+2

TOP_BUILD ?= $(BUILD_DIR)/top
TOP_FILELIST ?= rtl/mkb_test.f
TOP_LANES ?= $(shell sed -n 's/^+define+MKB_LANES=//p' $(TOP_FILELIST))
TOP_NTAPS ?= $(shell sed -n 's/^+define+MKB_NTAPS=//p' $(TOP_FILELIST))
TOP_GRAD_LANES ?= $(shell sed -n 's/^+define+MKB_GRAD_LANES=//p' $(TOP_FILELIST))
TOP_TESTS := smoke qpsk qam16 ted-edge backpressure overflow hw-reset sw-reset gap zero slips slip-target-qpsk slip-target-qam16
TOP_TESTS += frontend-qpsk frontend-qam16 slip-rate backend relock dd-quadrants singular lock-time lock-rotation
TOP_TESTS += lock-45-degrees
TOP_TESTS += target-cpr cpr-rewrite joint-r2 joint-entry-y-slip target-ber
TOP_TESTS += monitor-qpsk monitor-qam16 monitor-offset capture
TOP_TESTS += bypass
TOP_TESTS += ingress-range los pol-off dd-returns
TOP_TESTS += timing-restart pol-return dd-settle

TOP_CXX := $(wildcard dv/tb/*.cpp) $(filter-out dv/model/test_%,$(wildcard dv/model/*.cpp))
TOP_TAPS := $(wildcard dv/tb/*_taps.sv)
TOP_DEPS := $(TOP_CXX) $(TOP_TAPS) $(wildcard dv/tb/*.h dv/model/*.h rtl/*.f rtl/*.vlt rtl/*.sv rtl/*/*.sv rtl/*/*.svh)
TOP_BIN := $(TOP_BUILD)/Vmkb_top

# -ffp-contract=off keeps the channel bit-identical on hosts with fused multiply-add
TOP_CFLAGS := -std=c++17 -ffp-contract=off -DMKB_LANES=$(TOP_LANES) -DMKB_NTAPS=$(TOP_NTAPS) \
  -DMKB_GRAD_LANES=$(TOP_GRAD_LANES)

# PROBE_HOLD=1 adds the ingress hold of the offset probe, in a model of its own
TOP_TAPS += $(if $(PROBE_HOLD),dv/tb/mkb_probe_hold.sv)

$(TOP_BIN): $(TOP_DEPS)
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) --cc --exe --build \
	  --top-module mkb_top --Mdir $(TOP_BUILD) -o Vmkb_top -CFLAGS "$(TOP_CFLAGS)" \
	  -f $(TOP_FILELIST) $(TOP_TAPS) $(abspath $(TOP_CXX))

# every test starts from a random flop state, TRACE=1 to 3 prints an event trace, and
# PLL_LAG gives the sampling PLL a first-order lag of that many clocks
PLL_LAG ?= 0
.PHONY: top-build test-top $(addprefix test-top-,$(TOP_TESTS))
top-build: $(TOP_BIN)

$(addprefix test-top-,$(filter-out target-ber slip-rate,$(TOP_TESTS))): test-top-%: $(TOP_BIN)
	$(TOP_BIN) $(VERILATOR_RUN_FLAGS) +verilator+seed+$(SEED) +seed=$(SEED) +test=$(subst -,_,$*) \
	  +pll_lag=$(PLL_LAG) $(if $(TRACE),+trace=$(TRACE)) $(if $(COVERAGE),+verilator+coverage+file+$(TOP_BUILD)/coverage-$*.dat)

test-top: $(addprefix test-top-,$(TOP_TESTS))

# target (b): one run of the block per SNR, then the float model on the same
# ADC samples and the penalty at BER 1e-3
TARGET_B_DIR ?= $(TOP_BUILD)/target-b
TARGET_B_SNRS ?= 16 17 18 19 20 21
TARGET_B_FRAMES ?= 34
TARGET_B_ARGS ?=

test-top-target-ber: $(TOP_BIN)
	rm -rf $(TARGET_B_DIR)
	mkdir -p $(TARGET_B_DIR)
	for snr in $(TARGET_B_SNRS); do \
	  $(TOP_BIN) $(VERILATOR_RUN_FLAGS) +verilator+seed+$(SEED) +seed=$(SEED) +test=target_ber \
	    +snr=$$snr +frames=$(TARGET_B_FRAMES) +dump=$(TARGET_B_DIR) +pll_lag=$(PLL_LAG) $(TARGET_B_ARGS) \
	    $(if $(COVERAGE),+verilator+coverage+file+$(TOP_BUILD)/coverage-target-ber-$$snr.dat) || exit 1; \
	done
	$(PYTHON) dv/float/target_ber.py $(TARGET_B_DIR)

# carrier recovery slips of the 16-QAM front-end case without skew or offset,
# one run of the block per seed, then the float model on the same input
# symbols and the comparison of their slip counts
SLIP_RATE_DIR ?= $(TOP_BUILD)/slip-rate
SLIP_RATE_SEEDS ?= 1 2
SLIP_RATE_FRAMES ?= 700

test-top-slip-rate: $(TOP_BIN)
	rm -rf $(SLIP_RATE_DIR)
	mkdir -p $(SLIP_RATE_DIR)
	for seed in $(SLIP_RATE_SEEDS); do \
	  $(TOP_BIN) $(VERILATOR_RUN_FLAGS) +verilator+seed+$$seed +seed=$$seed +test=slip_rate \
	    +frames=$(SLIP_RATE_FRAMES) +dump=$(SLIP_RATE_DIR) +pll_lag=$(PLL_LAG) \
	    $(if $(COVERAGE),+verilator+coverage+file+$(TOP_BUILD)/coverage-slip-rate-$$seed.dat) || exit 1; \
	done
	$(PYTHON) dv/float/slip_rate.py $(SLIP_RATE_DIR)

# models on their own
MODEL_TEST := $(TOP_BUILD)/test_models
MODEL_CXX := $(filter-out dv/model/test_%,$(wildcard dv/model/*.cpp))

$(MODEL_TEST): dv/model/test_models.cpp $(MODEL_CXX) $(wildcard dv/model/*.h)
	@mkdir -p $(dir $@)
	$(CXX) $(TOP_CFLAGS) -Wall -o $@ dv/model/test_models.cpp $(MODEL_CXX)

.PHONY: test-model
test-model: $(MODEL_TEST)
	$(MODEL_TEST)

# settling and deviation of the frequency-offset model on the channel's
# symbols at every build, outside CI
FOE_SETTLING := $(TOP_BUILD)/test_foe_settling
FOE_SETTLING_LANES ?= 4 16 64

$(FOE_SETTLING): dv/model/test_foe_settling.cpp $(MODEL_CXX) $(wildcard dv/model/*.h)
	@mkdir -p $(dir $@)
	$(CXX) $(TOP_CFLAGS) -Wall -o $@ dv/model/test_foe_settling.cpp $(MODEL_CXX)

.PHONY: foe-settling
foe-settling: $(FOE_SETTLING)
	$(FOE_SETTLING) $(FOE_SETTLING_LANES)

# float model
.PHONY: test-float test-float-monitor float-eq3
test-float:
	cd dv/float && python3 test_float.py

test-float-monitor:
	cd dv/float && python3 test_monitor_float.py

float-eq3:
	cd dv/float && python3 eq3_points.py

# the top-level cases on the small and large builds, outside CI. Each build
# has one model, and its cases and seeds run side by side from it
# (BUILDS_JOBS at once, about 2 GiB each at the large build); a log per run
# goes to $(BUILDS_DIR) and the summary lists every run that failed.
BUILDS_DIR ?= $(BUILD_DIR)/builds
BUILDS_JOBS ?= 4
BUILDS_SEEDS ?= 1 2 3 4
BUILDS_CASES ?= qpsk qam16 slips relock backpressure sw-reset singular frontend-qpsk frontend-qam16
BUILDS_CASES += timing-restart pol-return dd-settle
BUILDS_TARGETS ?= lock-time slip-target-qpsk slip-target-qam16
BUILDS_RUNS := $(foreach build,small large,$(foreach case,$(BUILDS_CASES),$(foreach seed,$(BUILDS_SEEDS),$(build)/$(case)/$(seed))))
BUILDS_LARGE_TARGETS ?= target-cpr
BUILDS_RUNS += $(foreach build,small large,$(foreach case,$(BUILDS_TARGETS),$(build)/$(case)/1))
BUILDS_RUNS += $(foreach case,$(BUILDS_LARGE_TARGETS),large/$(case)/1)

.PHONY: test-top-builds test-top-target-ber-large builds-models $(addprefix builds-run/,$(BUILDS_RUNS))

builds-models:
	$(MAKE) --no-print-directory top-build TOP_FILELIST=rtl/mkb_small.f TOP_BUILD=$(BUILD_DIR)/top-small
	$(MAKE) --no-print-directory top-build TOP_FILELIST=rtl/mkb_large.f TOP_BUILD=$(BUILD_DIR)/top-large

test-top-builds: builds-models
	rm -rf $(BUILDS_DIR)
	$(MAKE) --no-print-directory -k -j$(BUILDS_JOBS) $(addprefix builds-run/,$(BUILDS_RUNS)) || true
	@failed=0; for run in $(BUILDS_RUNS); do \
	  log=$(BUILDS_DIR)/$$(echo $$run | tr / -).log; \
	  if [ -f $$log ] && grep -q '^PASS' $$log && ! grep -q '^FAIL' $$log && [ "$$(tail -n1 $$log)" = "exit 0" ]; then \
	    echo "pass $$run"; else echo "FAIL $$run"; failed=$$((failed + 1)); fi; \
	done; echo "$$failed failed of $(words $(BUILDS_RUNS))"; [ $$failed -eq 0 ]

$(addprefix builds-run/,$(BUILDS_RUNS)): builds-run/%:
	@mkdir -p $(BUILDS_DIR)
	@set -- $(subst /, ,$*); log=$(BUILDS_DIR)/$$1-$$2-$$3.log; \
	$(BUILD_DIR)/top-$$1/Vmkb_top $(VERILATOR_RUN_FLAGS) +verilator+seed+$$3 +seed=$$3 +test=$$(echo $$2 | tr - _) \
	  > $$log 2>&1 && code=0 || code=$$?; echo "exit $$code" >> $$log; echo "$* exit $$code"

# target (b) at the large build, one run of the block per SNR
test-top-target-ber-large:
	$(MAKE) --no-print-directory test-top-target-ber TOP_FILELIST=rtl/mkb_large.f TOP_BUILD=$(BUILD_DIR)/top-large

# the 16-QAM front-end case per carrier offset and seed, with the error power
# at the equalizer and frequency-offset outputs against the sent symbols, the
# strobe jitter, the bit errors and the slips, outside CI. PROBE_FREEZE lists
# the loops held from the second output superframe on (timing, adapt, dd,
# nco, and ingress in a model built with PROBE_HOLD=1), and PROBE_DUMP=1 also
# runs the float chain model on each run's ADC record. The offsets of ±1/8
# are those of the front-end cases, 2 % inside the estimator's range.
PROBE_OFFSETS ?= 0 0.05 -0.05 0.1 -0.1 0.1225 -0.1225
PROBE_SEEDS ?= 1 2 3 4
PROBE_FREEZE ?= none
PROBE_FRAMES ?= 8
PROBE_JOBS ?= 4
PROBE_DUMP ?=
PROBE_DIR ?= $(TOP_BUILD)/offset-probe/$(PROBE_FREEZE)
PROBE_RUNS := $(foreach seed,$(PROBE_SEEDS),$(foreach offset,$(PROBE_OFFSETS),$(seed)/$(offset)))

.PHONY: offset-probe $(addprefix offset-probe-run/,$(PROBE_RUNS))
offset-probe: $(TOP_BIN)
	rm -rf $(PROBE_DIR)
	mkdir -p $(PROBE_DIR)
	$(MAKE) --no-print-directory -k -j$(PROBE_JOBS) $(addprefix offset-probe-run/,$(PROBE_RUNS)) || true
	$(PYTHON) dv/float/offset_probe.py $(PROBE_DIR) $(if $(PROBE_DUMP),--float) --runs $(PROBE_RUNS)

# the float chain model again on the records of an earlier PROBE_DUMP=1 run,
# with PROBE_FLOAT_ARGS (--reshape, a change of the model that the block does
# not make, or --no-seed-shift, the unshifted seed)
PROBE_FLOAT_ARGS ?=
.PHONY: offset-probe-float
offset-probe-float:
	$(PYTHON) dv/float/offset_probe.py $(PROBE_DIR) --float $(PROBE_FLOAT_ARGS) --runs $(PROBE_RUNS)

$(addprefix offset-probe-run/,$(PROBE_RUNS)): offset-probe-run/%:
	$(TOP_BIN) $(VERILATOR_RUN_FLAGS) +verilator+seed+$(word 1,$(subst /, ,$*)) +seed=$(word 1,$(subst /, ,$*)) \
	  +test=offset_probe +offset=$(word 2,$(subst /, ,$*)) +frames=$(PROBE_FRAMES) +freeze=$(PROBE_FREEZE) \
	  +pll_lag=$(PLL_LAG) $(if $(PROBE_DUMP),+dump=$(PROBE_DIR)) $(if $(TRACE),+trace=$(TRACE)) \
	  > $(PROBE_DIR)/seed$(word 1,$(subst /, ,$*))-offset$(word 2,$(subst /, ,$*)).log 2>&1; \
	  echo "exit $$?" >> $(PROBE_DIR)/seed$(word 1,$(subst /, ,$*))-offset$(word 2,$(subst /, ,$*)).log
