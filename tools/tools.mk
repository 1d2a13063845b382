SYNTH_EXE := gatesyn
SYNTH_VERSION := gatesyn --version
SYNTH_THREADS ?= 4

# run record check
# The exit code alone is not trusted. The record must exist, come from this
# tool, end in pass and show the check named by the second argument passed.
define synth_record_check
import json, sys
record = json.load(open(sys.argv[1]))
checks = {check["name"]: check["state"] for check in record["checks"]}
counts = record["counts"]
print(f"{sys.argv[1]}: {record['end']}, {counts['errors']} errors, "
      f"{counts['warnings']} warnings, {record['volatile']['wall_s']} s")
sys.exit(not (record["tool"]["name"] == "gatesyn" and record["end"] == "pass"
              and record["exit_code"] == 0 and counts["errors"] == 0
              and checks.get(sys.argv[2]) == "pass"))
endef
export synth_record_check

define synth_elab
@mkdir -p $(BUILD_DIR)/elab
@rm -f $(BUILD_DIR)/elab/$(1).json
$(SYNTH_EXE) --run-record $(BUILD_DIR)/elab/$(1).json lint --top $(TOP) \
  --rules chip --no-latches -D SYNTHESIS -f rtl/mkb_$(1).f
@$(PYTHON) -c "$$synth_record_check" $(BUILD_DIR)/elab/$(1).json lint_rules
endef

define synth_run
@mkdir -p $(BUILD_DIR)/synth/$(2)-$(1)
@rm -f $(BUILD_DIR)/synth/$(2)-$(1)/run.json
$(SYNTH_EXE) --run-record $(BUILD_DIR)/synth/$(2)-$(1)/run.json tools/synth.tcl $(1) $(2) \
  $(BUILD_DIR)/synth/$(2)-$(1) $(SYNTH_THREADS) 2>&1 | tee $(BUILD_DIR)/synth/$(2)-$(1)/run.log
@$(PYTHON) -c "$$synth_record_check" $(BUILD_DIR)/synth/$(2)-$(1)/run.json netlist_written
@cat $(BUILD_DIR)/synth/$(2)-$(1)/results.txt
endef

# simulator
SIM_EXE := poppy
SIM_VERILATE := poppy verilate

# The gearbox and skid buffer start from random flop values drawn from the
# seed, so a state that only the reset clears is not taken for granted.
SIM_RANDOM_START := --two-state=random:$(SEED) --two-state-module mkb_gearbox --two-state-module mkb_skid

# a failed assertion or $error makes the simulator exit 1
.PHONY: test-gearbox-props-poppy
test-gearbox-props-poppy:
	$(SIM_EXE) sim --top $(test-gearbox-props_TOP) --seed $(SEED) $(SIM_RANDOM_START) \
	  $(addprefix +define+,$(test-gearbox-props_DEFINES)) $(test-gearbox-props_FLAGS) \
	  $(test-gearbox-props_SRC) $(test-gearbox-props_ARGS)

# the top-level harness built by the simulator's verilate mode, in its own folder
SIM_TOP_BUILD := $(BUILD_DIR)/top-poppy
SIM_TOP_TESTS := smoke qpsk

.PHONY: test-top-poppy $(patsubst %,test-top-%-poppy,$(SIM_TOP_TESTS))
$(patsubst %,test-top-%-poppy,$(SIM_TOP_TESTS)): test-top-%-poppy:
	$(MAKE) --no-print-directory test-top-$* VERILATOR="$(SIM_VERILATE)" TOP_BUILD=$(SIM_TOP_BUILD)

test-top-poppy:
	$(MAKE) --no-print-directory $(addprefix test-top-,$(SIM_TOP_TESTS)) \
	  VERILATOR="$(SIM_VERILATE)" TOP_BUILD=$(SIM_TOP_BUILD)

# The simulator counts no coverage, so its runs stay out of the coverage pass
# and CI runs them on their own.
SIM_TESTS := test-gearbox-props-poppy test-top-poppy

ifeq ($(COVERAGE),)
test: TESTS += $(SIM_TESTS)
endif
