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

ifeq ($(SYNTH_BUILD)-$(SYNTH_TOP),large-$(TOP))
synth: synth-large
else
synth:
	$(call synth_run,$(SYNTH_BUILD),$(SYNTH_TOP))
endif

# The large build does not fit whole in the memory of a shared machine, so it
# is synthesized by unit. Each unit runs alone, the ingress, the equalizer,
# the frequency-offset unit and the carrier recovery by their parts and then
# their glue with the parts as black boxes, and the top runs last with the
# units of LARGE_BOXES_mkb_top as black boxes.
# The other units are built in the top as well. A run is repeated only when a
# source file of its hierarchy, the constraints, the script or the figures of
# one of its boxes are newer than its result.
LARGE_PARTS := mkb_ingress_deskew mkb_farrow mkb_eq_fir mkb_foe_term mkb_phasor_rom mkb_derotate \
  mkb_cpr_tentative mkb_cpr_terms mkb_cpr_scan mkb_cpr_recursion mkb_cpr_relative mkb_cpr_normalize
LARGE_UNITS := mkb_rst_sync mkb_regs mkb_acq mkb_ted mkb_eq_adapt mkb_frame \
  mkb_slip mkb_demap mkb_gearbox mkb_skid mkb_monitor mkb_capture
LARGE_GLUE := mkb_ingress mkb_mimo_eq mkb_foe mkb_cpr mkb_cpr_phasor
LARGE_BOXES_mkb_mimo_eq := mkb_eq_fir
# The phasor table runs alone at its default parameters, which are those of
# the NCO's tables.
LARGE_BOXES_mkb_foe := mkb_foe_term mkb_phasor_rom mkb_derotate
LARGE_BOXES_mkb_cpr := mkb_cpr_tentative mkb_cpr_terms mkb_cpr_scan mkb_cpr_recursion mkb_cpr_relative \
  mkb_cpr_phasor

# The phasor step is a glue of its own with its 128 normalizations as boxes,
# because whole it holds so many registers that the clock tree of the layout
# estimate makes its outputs late.
LARGE_BOXES_mkb_cpr_phasor := mkb_cpr_normalize

# The deskew and interpolation of each rail read only registers of the glue
# and each other. The other parts of the ingress stay in the glue, because
# the dc and the loops take the software reset and the commands of the unit
# straight from its ports, and the loops form q · a after a register.
LARGE_BOXES_mkb_ingress := mkb_ingress_deskew mkb_farrow

# Units with a path from an input to an output, or with logic behind their
# output registers, stay in the top.
LARGE_BOXES_mkb_top := mkb_ingress mkb_ted mkb_mimo_eq mkb_eq_adapt mkb_foe mkb_cpr mkb_slip \
  mkb_demap mkb_monitor

# memory in GB that must be free before a run of the large build starts
SYNTH_FREE_GB ?= 0

LARGE_DIR = $(BUILD_DIR)/synth
LARGE_SUMMARY = $(LARGE_DIR)/large-summary.txt
large_folder = $(LARGE_DIR)/$(1)-large$(if $(filter $(1),$(LARGE_GLUE) $(TOP)),-boxed)
large_figures = $(call large_folder,$(1))/figures.json
LARGE_RUNS = $(LARGE_PARTS) $(LARGE_UNITS) $(LARGE_GLUE) $(TOP)

.PHONY: synth-large large-runs
synth-large:
	@mkdir -p $(LARGE_DIR); status=0; \
	$(MAKE) --no-print-directory -k LARGE_RULES=1 large-runs || status=$$?; \
	$(PYTHON) syn/synth_table.py --top $(TOP) $(foreach run,$(LARGE_RUNS),--run $(run)=$(call large_folder,$(run))) \
	  $(foreach run,$(LARGE_GLUE) $(TOP),--boxes $(run)=$(subst $(space),$(comma),$(LARGE_BOXES_$(run)))) \
	  -o $(LARGE_SUMMARY) || status=1; \
	exit $$status

ifdef LARGE_RULES
large-runs: $(foreach run,$(LARGE_RUNS),$(call large_figures,$(run)))

large_sources = syn/mkb.sdc tools/synth.tcl $(shell $(PYTHON) syn/rtl_deps.py rtl/mkb_large.f $(1))

define large_rule
$(call large_folder,$(1))/run.json: $(call large_sources,$(1)) \
  $(if $(LARGE_BOXES_$(1)),syn/box_model.py $(foreach box,$(LARGE_BOXES_$(1)),$(call large_figures,$(box))))
	@while [ $$$$(free -g | awk '/^Mem:/ {print $$$$7}') -lt $(SYNTH_FREE_GB) ]; do sleep 60; done
	$(if $(LARGE_BOXES_$(1)),$$(MAKE) --no-print-directory LARGE_RULES= synth-boxed SYNTH_BUILD=large \
	  BOXED_TOP=$(1) BOXES="$(LARGE_BOXES_$(1))",$$(MAKE) --no-print-directory LARGE_RULES= synth-part-$(1) \
	  SYNTH_BUILD=large) \
	  || { rm -f $$@; exit 1; }

$(call large_figures,$(1)): $(call large_folder,$(1))/run.json tools/synth_figures.py
	$(SYNTH_FIGURES) $$(@D) $(1)
endef
$(foreach run,$(LARGE_RUNS),$(eval $(call large_rule,$(run))))
endif

# The whole carrier recovery at the large build does not fit in memory on a
# shared machine, so its clocked parts are synthesized one at a time.
CPR_PARTS := mkb_cpr_alpha_table mkb_cpr_tentative mkb_cpr_terms mkb_cpr_scan mkb_cpr_recursion \
  mkb_cpr_relative mkb_cpr_phasor

.PHONY: synth-cpr-parts
synth-cpr-parts: $(addprefix synth-part-,$(CPR_PARTS))

synth-part-%:
	$(call synth_run,$(SYNTH_BUILD),$*)
	$(SYNTH_FIGURES) $(BUILD_DIR)/synth/$*-$(SYNTH_BUILD) $*

# A unit or the top with its largest parts or units taken in as black boxes,
# each timed by a model of its ports and counted at the area of its own run,
# whose figures must be there unless BOX_AREAS gives it (MODULE=AREA). The
# results go to the folder TOP-BUILD-boxed.
BOXED_TOP ?= $(TOP)
BOXES ?=
BOX_AREAS ?=
BOXED_DIR = $(BUILD_DIR)/synth/$(BOXED_TOP)-$(SYNTH_BUILD)-boxed

.PHONY: synth-boxed
synth-boxed: export SYNTH_BOX_LIB = $(abspath $(BOXED_DIR)/boxes.lib)
synth-boxed: export SYNTH_BOXES = $(BOXES)
synth-boxed:
	$(if $(strip $(BOXES)),,$(error BOXES names no module))
	mkdir -p $(BOXED_DIR)
	$(call synth_ports,$(SYNTH_BUILD),$(BOXES),$(BOXED_DIR)/ports.json)
	$(PYTHON) syn/box_model.py --sdc syn/mkb.sdc --ports $(BOXED_DIR)/ports.json \
	  --results $(BUILD_DIR)/synth --build $(SYNTH_BUILD) $(addprefix --box ,$(BOXES)) \
	  $(addprefix --area ,$(BOX_AREAS)) \
	  -o $(BOXED_DIR)/boxes.lib
	$(call synth_run,$(SYNTH_BUILD),$(BOXED_TOP),,,,,-boxed)

# real multipliers of each unit, or of the modules named, at one build
MULTIPLIER_MODULES ?= mkb_ingress mkb_ted mkb_mimo_eq mkb_eq_adapt mkb_foe mkb_cpr mkb_frame \
  mkb_slip mkb_demap mkb_gearbox mkb_skid mkb_monitor mkb_capture mkb_regs mkb_acq
MULTIPLIER_DIR = $(BUILD_DIR)/multipliers/$(SYNTH_BUILD)

.PHONY: multipliers
multipliers:
	mkdir -p $(MULTIPLIER_DIR)
	$(foreach module,$(MULTIPLIER_MODULES),$(call synth_reference,$(SYNTH_BUILD),$(module),$(MULTIPLIER_DIR)/$(module).v) &&) true
	$(PYTHON) syn/count_multipliers.py $(addprefix $(MULTIPLIER_DIR)/,$(addsuffix .v,$(MULTIPLIER_MODULES))) \
	  | tee $(MULTIPLIER_DIR)/counts.txt

# Each unit is synthesized, laid out to the routed design and checked
# against its RTL at the test build, outside CI. A unit that fails is
# reported and the others still run.
PNR_BUILD ?= test
PNR_UNITS ?= mkb_acq mkb_slip mkb_gearbox mkb_regs mkb_capture mkb_skid mkb_ted mkb_demap mkb_frame

# Units of over 40,000 cells at the test build run by part. Each part runs
# alone with its own ports. The tentative pass and the phasor of the carrier
# recovery run whole at 48,481 and 77,212 cells, because the carrier recovery
# has no smaller build than four lanes and their own logic lies outside their
# parts.
PNR_PARTS ?= mkb_monitor_accum mkb_monitor_phase mkb_serial_divide \
  mkb_foe_estimator mkb_nco mkb_derotate \
  mkb_ingress_deskew mkb_farrow mkb_ingress_dc mkb_ingress_gain mkb_ingress_loops mkb_ingress_los \
  mkb_eq_fir \
  mkb_eq_adapt_error mkb_eq_adapt_power mkb_eq_adapt_dd mkb_eq_guard mkb_eq_delay_line \
  mkb_eq_adapt_grad mkb_eq_adapt_update \
  mkb_cpr_terms mkb_cpr_scan mkb_cpr_recursion mkb_cpr_relative \
  mkb_cpr_normalize mkb_cpr_hold mkb_cpr_unwrap mkb_cpr_fourth mkb_cpr_tentative mkb_cpr_phasor

# The delay line runs at the depth that the adaptation gives it.
PNR_PARAMETERS_mkb_eq_delay_line := DEPTH=128

# The gradient and the update run at three taps, the smallest odd filter with
# taps on both sides of the centre. The gradient also sums two lanes in place
# of four, and the update keeps four, so that its gradient input has the width
# of the test build.
PNR_DEFINES_mkb_eq_adapt_grad := MKB_LANES=4 MKB_NTAPS=3 MKB_GRAD_LANES=2
PNR_DEFINES_mkb_eq_adapt_update := MKB_LANES=4 MKB_NTAPS=3 MKB_GRAD_LANES=4

# The logic of each split unit around its parts, laid out with the parts cut
# out. Each pin of a part becomes a port of the glue, and the equivalence
# check puts the parts back as black boxes.
PNR_GLUE ?= mkb_monitor mkb_foe mkb_ingress mkb_mimo_eq mkb_eq_adapt mkb_cpr
PNR_BOXES_mkb_monitor := mkb_monitor_accum mkb_monitor_phase mkb_serial_divide
PNR_BOXES_mkb_foe := mkb_foe_estimator mkb_nco mkb_derotate
PNR_BOXES_mkb_ingress := mkb_ingress_deskew mkb_farrow mkb_ingress_dc mkb_ingress_gain \
  mkb_ingress_loops mkb_ingress_los
PNR_BOXES_mkb_mimo_eq := mkb_eq_fir
PNR_BOXES_mkb_eq_adapt := mkb_eq_adapt_error mkb_eq_adapt_dd mkb_eq_delay_line mkb_eq_adapt_grad \
  mkb_eq_adapt_update mkb_eq_guard mkb_eq_adapt_power

# The alpha table passes its inputs to its outputs in the same clock, so it is
# laid out in the glue of the carrier recovery, where synthesis builds it too.
PNR_BOXES_mkb_cpr := mkb_cpr_tentative mkb_cpr_terms mkb_cpr_scan mkb_cpr_recursion \
  mkb_cpr_relative mkb_cpr_phasor

PNR_DIR := $(BUILD_DIR)/pnr
PNR_CORES ?= 4
PNR_ALL = $(PNR_UNITS) $(PNR_PARTS) $(PNR_GLUE)

# Layouts run PNR_JOBS at a time, each with PNR_CORES cores. The longest runs
# are started first, so that no long run is left alone at the end, and a run
# starts only once PNR_FREE_GB of memory is free, because a layout of tens of
# thousands of cells takes several GB.
PNR_JOBS ?= 1
PNR_FREE_GB ?= 0
PNR_LONG := mkb_eq_adapt_dd mkb_monitor_phase mkb_cpr_phasor mkb_foe_estimator mkb_eq_adapt_grad \
  mkb_eq_adapt_update mkb_ingress_gain mkb_cpr_tentative mkb_demap
PNR_ORDER = $(filter $(PNR_ALL),$(PNR_LONG)) $(filter-out $(PNR_LONG),$(PNR_ALL))

pnr:
	@mkdir -p $(PNR_DIR); status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) --output-sync=target $(addprefix pnr-,$(PNR_ORDER)) || status=1; \
	$(PYTHON) tools/pnr_check.py $(addprefix $(PNR_DIR)/,$(PNR_ALL)) | tee $(PNR_DIR)/results.txt || status=1; \
	exit $$status

pnr-%:
	@while [ $$(free -g | awk '/^Mem:/ {print $$7}') -lt $(PNR_FREE_GB) ]; do sleep 20; done
	$(call pnr_run,$*)

clean:
	rm -rf $(BUILD_DIR)
