# proofs by k-induction, each with a cover run that shows the properties are
# not vacuous

FORMAL_PROOFS := skid compact output_stage eq_bank shadow capture acq
SBY ?= sby

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

# The control proofs run at the sizes of the three builds, with one cover
# run at the test build.
FORMAL_BUILD_TASKS := prove_test prove_small prove_large cover
FORMAL_TASKS_eq_bank := $(FORMAL_BUILD_TASKS)
FORMAL_TASKS_shadow := $(FORMAL_BUILD_TASKS)
FORMAL_TASKS_capture := $(FORMAL_BUILD_TASKS)
FORMAL_TASKS_acq := $(FORMAL_BUILD_TASKS)

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	mkdir -p $(BUILD_DIR)/formal
	for task in $(or $(FORMAL_TASKS_$*),prove cover); do \
	  (cd dv/formal && $(SBY) -f $*.sby -d $(abspath $(BUILD_DIR))/formal/$*-$$task $$task) || exit 1; \
	done
