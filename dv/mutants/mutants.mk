# planted-fault runs, one copy of the committed tree per mutant
MUTANT_UNITS ?=
MUTANT_JOBS ?= 2

.PHONY: mutants
mutants:
	$(if $(strip $(MUTANT_UNITS)),,$(error MUTANT_UNITS names no unit))
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) $(addprefix --unit ,$(MUTANT_UNITS))
