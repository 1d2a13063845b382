# proofs at four lanes, each by k-induction, with a cover run that shows the
# properties are not vacuous

FORMAL_PROOFS := skid compact output_stage eq_bank shadow capture acq
SBY ?= sby

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	mkdir -p $(BUILD_DIR)/formal
	cd dv/formal && $(SBY) -f $*.sby -d $(abspath $(BUILD_DIR))/formal/$*-prove prove
	cd dv/formal && $(SBY) -f $*.sby -d $(abspath $(BUILD_DIR))/formal/$*-cover cover
