VERILATOR ?= verilator
COVERAGE ?=

# The run-once code (constructors, coverage-point tables, initial blocks) is
# compiled at -O0 and the rest at -O2. Files and functions are split small
# because the compiler's time grows faster than the size of one function, and
# one unsplit clocked function of the coverage model took it over 20 minutes.
VERILATOR_OPT := -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2 OPT_SLOW=-O0" \
  --output-split 5000 --output-split-cfuncs 2000
VERILATOR_TEST_FLAGS := -Wall -Wno-fatal --assert --x-assign unique --x-initial unique \
  $(VERILATOR_OPT) -j $(JOBS) rtl/mkb_lint.vlt
VERILATOR_RUN_FLAGS := +verilator+rand+reset+2

ifneq ($(COVERAGE),)
VERILATOR_TEST_FLAGS += --coverage-line --coverage-user
endif

# test entry
# A test that names NAME_TOP, NAME_F (file lists) and NAME_SRC, and may add
# NAME_DEFINES, NAME_FLAGS, NAME_ARGS, NAME_SEED and NAME_DEPS. C++ sources
# make a harness with its own main, else the testbench gets a generated one.
# A test that sets NAME_BUILD to another test runs that test's program with
# its own arguments, so one model serves several tests.
define verilator_test
$(1)_DIR := $(BUILD_DIR)/$(1)
$(1)_CPP := $$(filter %.cpp %.cc,$$($(1)_SRC))
$(1)_PROGRAM := $$(or $$($(1)_BUILD),$(1))

.PHONY: $(1) $(1)-build
$(1)-build: $$($(1)_DEPS)
	@mkdir -p $$($(1)_DIR)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) \
	  $$(if $$($(1)_CPP),--cc --exe --build,--binary) \
	  --top-module $$($(1)_TOP) --Mdir $$($(1)_DIR) -o $(1) \
	  $$(addprefix +define+,$$($(1)_DEFINES)) \
	  $$(addprefix -f ,$$($(1)_F)) $$($(1)_FLAGS) \
	  $$(filter-out $$($(1)_CPP),$$($(1)_SRC)) $$(abspath $$($(1)_CPP))

$(1): $$($(1)_PROGRAM)-build
	$(BUILD_DIR)/$$($(1)_PROGRAM)/$$($(1)_PROGRAM) $(VERILATOR_RUN_FLAGS) \
	  +verilator+seed+$$(or $$($(1)_SEED),$(SEED)) \
	  $$(if $(COVERAGE),+verilator+coverage+file+$$($(1)_DIR)/coverage.dat) $$($(1)_ARGS)
endef

$(foreach test,$(TESTS) $(TESTS_FULL),$(if $($(test)_TOP),$(eval $(call verilator_test,$(test)))))
