SYNTH_EXE := gatesyn
SYNTH_VERSION := gatesyn --version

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
  $(BUILD_DIR)/synth/$(2)-$(1) 2>&1 | tee $(BUILD_DIR)/synth/$(2)-$(1)/run.log
@$(PYTHON) -c "$$synth_record_check" $(BUILD_DIR)/synth/$(2)-$(1)/run.json netlist_written
@cat $(BUILD_DIR)/synth/$(2)-$(1)/results.txt
endef
