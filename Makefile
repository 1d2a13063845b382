SHELL := bash
.SHELLFLAGS := -eo pipefail -c

BUILDS := test small large
TOP := mkb_top
BUILD_DIR := build
PYTHON ?= python3
SEED ?= 1
JOBS ?= 4
TEST_JOBS ?= 4

include tools/tools.mk
include dv/tb/top.mk
include dv/gate/gate.mk
include dv/tests.mk
include dv/verilator.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk

# The simulator's dataflow pass is left out of lint because it spends minutes
# on the 64-lane gearbox shifters and finds nothing that lint reports.
VERILATOR_LINT := verilator --lint-only --quiet-stats -Wall -fno-dfg --top-module $(TOP) rtl/mkb_lint.vlt
# A width cast is kept where another build or parameter can make the width
# differ, so a cast that is the identity at one build is not an error.
SLANG_LINT := slang -q -Wextra -Werror -Wno-useless-cast --top $(TOP)

.PHONY: all ci check-tools lint elab test coverage synth pnr clean
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: ci

# every unit runs at the top level, so the whole mutant table runs in CI
CI_MUTANT_UNITS := $(shell sed -n 's/^m[0-9]*,[^,]*,[0-9]*,\([a-z_]*\),.*/\1/p' dv/mutants/mutants.csv | sort -u)

# per-landing checks, in order. The test suite runs once, inside the
# coverage pass, and the second simulator's runs follow it.
ci:
	$(MAKE) --no-print-directory -j3 --output-sync=target lint
	$(MAKE) --no-print-directory coverage JOBS=8
	$(PYTHON) dv/run_tests.py --jobs 2 --build $(BUILD_DIR) $(SIM_TESTS)
	$(MAKE) --no-print-directory formal
	$(MAKE) --no-print-directory mutants MUTANT_UNITS="$(CI_MUTANT_UNITS)" MUTANT_JOBS=4
	$(MAKE) --no-print-directory -j3 --output-sync=target elab

check-tools:
	@for tool in verilator slang $(PYTHON) $(SYNTH_EXE); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH" >&2; exit 1; }; \
	done
	@verilator --version
	@slang --version
	@$(SYNTH_VERSION)

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR_LINT) -f rtl/mkb_$*.f
	$(SLANG_LINT) -f rtl/mkb_$*.f

# elaboration by synthesis
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(call synth_elab,$*)

test: top-build
	$(PYTHON) dv/run_tests.py --jobs $(TEST_JOBS) --build $(BUILD_DIR) $(TESTS)

# the test suite again with line, branch and cover-point counting, in its
# own build folder so the plain test models are left alone
COVERAGE_DIR := $(BUILD_DIR)/coverage

coverage:
	$(MAKE) --no-print-directory test COVERAGE=1 BUILD_DIR=$(COVERAGE_DIR)
	$(PYTHON) dv/coverage.py --exclude dv/coverage.exclude $(COVERAGE_DIR)

# full-size synthesis to the slow corner, outside CI
SYNTH_BUILD ?= large
SYNTH_TOP ?= $(TOP)

synth:
	$(call synth_run,$(SYNTH_BUILD),$(SYNTH_TOP))

# The whole carrier recovery at the large build does not fit in memory on a
# shared machine, so its clocked parts are synthesized one at a time.
CPR_PARTS := mkb_cpr_alpha_table mkb_cpr_tentative mkb_cpr_terms mkb_cpr_scan mkb_cpr_recursion \
  mkb_cpr_relative mkb_cpr_phasor

.PHONY: synth-cpr-parts
synth-cpr-parts: $(addprefix synth-part-,$(CPR_PARTS))

synth-part-%:
	$(call synth_run,$(SYNTH_BUILD),$*)

# Each unit is synthesized, laid out to the routed design and checked
# against its RTL at the test build, one unit at a time, outside CI. A unit
# that fails is reported and the others still run.
PNR_BUILD ?= test
PNR_UNITS ?= mkb_acq mkb_slip mkb_gearbox mkb_regs mkb_capture mkb_skid mkb_ted mkb_demap mkb_frame

# Units of over 40,000 cells at the test build run by part. Each part runs
# alone with its own ports, so the glue of its unit is left out.
PNR_PARTS ?= mkb_monitor_accum mkb_monitor_phase mkb_serial_divide \
  mkb_foe_estimator mkb_nco mkb_derotate \
  mkb_ingress_deskew mkb_farrow mkb_ingress_dc mkb_ingress_gain mkb_ingress_loops mkb_ingress_los \
  mkb_eq_fir \
  mkb_eq_adapt_error mkb_eq_adapt_power mkb_eq_adapt_dd mkb_eq_guard \
  mkb_cpr_alpha_table mkb_cpr_terms mkb_cpr_scan mkb_cpr_recursion mkb_cpr_relative \
  mkb_cpr_normalize mkb_cpr_hold mkb_cpr_unwrap mkb_cpr_fourth
PNR_DIR := $(BUILD_DIR)/pnr
PNR_CORES ?= 4

pnr:
	@mkdir -p $(PNR_DIR); failed=; \
	for unit in $(PNR_UNITS) $(PNR_PARTS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	$(PYTHON) tools/pnr_check.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS) $(PNR_PARTS)) | tee $(PNR_DIR)/results.txt; \
	if [ -n "$$failed" ]; then echo "error: failed:$$failed" >&2; exit 1; fi

pnr-%:
	$(call pnr_run,$*)

clean:
	rm -rf $(BUILD_DIR)
