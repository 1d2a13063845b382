# planted-fault runs, one copy of the committed tree per mutant, by default
# of every unit in the table
MUTANT_UNITS ?= $(shell sed -n 's/^m[0-9]*,[^,]*,[0-9]*,\([a-z_]*\),.*/\1/p' dv/mutants/mutants.csv | sort -u)
MUTANT_JOBS ?= 2

.PHONY: mutants
mutants:
	$(if $(strip $(MUTANT_UNITS)),,$(error MUTANT_UNITS names no unit))
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) $(addprefix --unit ,$(MUTANT_UNITS))
