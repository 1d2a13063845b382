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

# The third argument, if given, is the folder for the stages of synthesis,
# the fourth a file list in place of that of the build, the fifth the
# parameters of the top module as NAME=VALUE, the sixth the modules kept as
# black boxes and the seventh a suffix of the result folder.
define synth_run
@mkdir -p $(BUILD_DIR)/synth/$(2)-$(1)$(7)
@rm -f $(BUILD_DIR)/synth/$(2)-$(1)$(7)/run.json
$(SYNTH_EXE) --run-record $(BUILD_DIR)/synth/$(2)-$(1)$(7)/run.json tools/synth.tcl \
  $(or $(4),rtl/mkb_$(1).f) $(2) $(BUILD_DIR)/synth/$(2)-$(1)$(7) $(SYNTH_THREADS) \
  $(if $(3),-stages $(3)) $(addprefix -parameter ,$(5)) $(addprefix -blackbox ,$(6)) 2>&1 | tee $(BUILD_DIR)/synth/$(2)-$(1)$(7)/run.log
@$(PYTHON) -c "$$synth_record_check" $(BUILD_DIR)/synth/$(2)-$(1)$(7)/run.json netlist_written
@cat $(BUILD_DIR)/synth/$(2)-$(1)$(7)/results.txt
endef

# figures of one run into figures.json, for the summary of the large build
SYNTH_FIGURES = $(PYTHON) tools/synth_figures.py

# ports of the modules named by the second argument at one build, as JSON
define synth_ports
$(SYNTH_EXE) ports $(addprefix --top ,$(2)) -D SYNTHESIS -D MKB_ASAP7_MACROS -f rtl/mkb_$(1).f -o $(3)
endef

# simulator
SIM_EXE := poppy
SIM_VERILATE := poppy verilate

# The gearbox and skid buffer start from random flop values drawn from the
# seed, so a state that only the reset clears is not taken for granted.
SIM_RANDOM_START := --two-state=random:$(SEED) --two-state-module mkb_gearbox --two-state-module mkb_skid

# a failed assertion or $error makes the simulator exit 1
.PHONY: test-gearbox-props-4state
test-gearbox-props-4state:
	$(SIM_EXE) sim --top $(test-gearbox-props_TOP) --seed $(SEED) $(SIM_RANDOM_START) \
	  $(addprefix +define+,$(test-gearbox-props_DEFINES)) $(test-gearbox-props_FLAGS) \
	  $(test-gearbox-props_SRC) $(test-gearbox-props_ARGS)

# The control properties start with every flop unknown, in four states, and
# reset them by a falling edge at time 0, so a control flop that the reset
# misses leaves its unknown value in the checks.
.PHONY: test-control-props-4state
test-control-props-4state:
	$(SIM_EXE) sim --top $(test-control-props_TOP) --seed $(SEED) \
	  $(addprefix +define+,$(test-control-props_DEFINES)) $(test-control-props_FLAGS) \
	  $(test-control-props_SRC) $(test-control-props_ARGS)

# the top-level harness built by the simulator's verilate mode, in its own folder
SIM_TOP_BUILD := $(BUILD_DIR)/top-cross
SIM_TOP_TESTS := smoke qpsk

.PHONY: test-top-cross $(patsubst %,test-top-%-cross,$(SIM_TOP_TESTS))
$(patsubst %,test-top-%-cross,$(SIM_TOP_TESTS)): test-top-%-cross:
	$(MAKE) --no-print-directory test-top-$* VERILATOR="$(SIM_VERILATE)" TOP_BUILD=$(SIM_TOP_BUILD)

test-top-cross:
	$(MAKE) --no-print-directory $(addprefix test-top-,$(SIM_TOP_TESTS)) \
	  VERILATOR="$(SIM_VERILATE)" TOP_BUILD=$(SIM_TOP_BUILD)

# The simulator counts no coverage, so its runs stay out of the coverage pass
# and CI runs them on their own.
SIM_TESTS := test-gearbox-props-4state test-control-props-4state test-top-cross

ifeq ($(COVERAGE),)
test: TESTS += $(SIM_TESTS)
endif

# layout
PNR_EXE := laypnr
EQ_EXE := eqcheck
PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_MACROS := fakeram7_256x32 fakeram7_64x256 fakeregfile_64x64

# slow corner cells and the macros, for the reference and the equivalence check
PNR_EQ_LIBS = $(addprefix $(PNR_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(addsuffix .lib,$(PNR_MACROS)))

comma := ,
empty :=
space := $(empty) $(empty)

# The equivalence check refuses inputs in its working folder, so they lie in
# eq/ below the unit's folder, and it runs there. Where the reference holds an
# unknown value (a read past the end of an array, say), that value is taken
# as free for the netlist to choose, as it is for synthesis.
define pnr_eq_job
input_paths:
  - ['eq/ref.v', 'eq/ref.v.boxes']
  - ['eq/net.v', 'eq/ref.v.boxes']
verilog_design1_top: '@TOP@'
verilog_design2_top: '@TOP@'
liberty_files: [$(subst $(space),$(comma)$(space),$(foreach lib,$(PNR_EQ_LIBS),'$(lib)'))]
mode: replace
golden_x: @GOLDEN_X@
coarse_cells: true
clock: ['clk_i']
hints: ['eq/stages']
budget_wall_s: $(PNR_EQ_WALL_S)
report_json: eq/report.json
log_file: eq/eqcheck.log
threads: $(PNR_CORES)
endef
export pnr_eq_job

PNR_EQ_WALL_S ?= 3600

# A unit with PNR_DEFINES_UNIT is built from the common file list with those
# defines alone, as the build "reduced". PNR_PARAMETERS_UNIT sets parameters
# of the unit itself. A unit with PNR_BOXES_UNIT is synthesized with those
# parts as black boxes, and only the logic around them is laid out.
pnr_build = $(if $(PNR_DEFINES_$(1)),reduced,$(PNR_BUILD))
pnr_synth_name = $(call pnr_build,$(1))$(if $(PNR_BOXES_$(1)),-glue)
pnr_synth_dir = $(BUILD_DIR)/synth/$(1)-$(call pnr_synth_name,$(1))
pnr_files = $(if $(PNR_DEFINES_$(1)),$(call pnr_synth_dir,$(1))/files.f,rtl/mkb_$(PNR_BUILD).f)
pnr_netlist = $(if $(PNR_BOXES_$(1)),$(PNR_DIR)/$(1)/glue.v,$(call pnr_synth_dir,$(1))/$(1).v)

# The check refuses parameters on an instance, so they are taken off the
# boxes of the netlist, as the reference and the wrapper have them.
pnr_unparameter := /\#(/s/ \#(.*) / /

# synthesis with the stages that guide the check, the flow from the netlist
# to the routed design, then the check of the routed netlist against the RTL
# The glue of a unit with boxes is checked in two jobs, the RTL against the
# netlist of synthesis with the stages as hints, and that netlist against the
# routed glue in its wrapper. The wrapper and the routed glue are flattened
# into one module whose cells keep the names of synthesis, so the second job
# pairs registers and macros by name. With the glue one level down it had to
# guess a pairing from behaviour, which the kept copies of control registers
# make ambiguous, and it gave no answer.
define pnr_run
$(if $(PNR_DEFINES_$(1)),mkdir -p $(call pnr_synth_dir,$(1)) && \
  printf '%s\n' $(addprefix +define+,$(PNR_DEFINES_$(1))) "-f rtl/mkb_common.f" > $(call pnr_files,$(1)))
$(call synth_run,$(call pnr_synth_name,$(1)),$(1),$(abspath $(call pnr_synth_dir,$(1))/stages),$(call pnr_files,$(1)),$(PNR_PARAMETERS_$(1)),$(PNR_BOXES_$(1)))
rm -rf $(PNR_DIR)/$(1)
mkdir -p $(PNR_DIR)/$(1)/eq
printf '%s\n' "build $(call pnr_build,$(1))" $(foreach item,$(PNR_DEFINES_$(1)) $(PNR_PARAMETERS_$(1)),"$(subst =, ,$(item))") \
  $(if $(PNR_BOXES_$(1)),"boxes $(subst $(space),$(comma),$(strip $(PNR_BOXES_$(1))))") > $(PNR_DIR)/$(1)/size.txt
$(SYNTH_EXE) ref --top $(1) $(addprefix --lib ,$(PNR_EQ_LIBS)) -D MKB_ASAP7_MACROS -f $(call pnr_files,$(1)) \
  $(addprefix -G ,$(PNR_PARAMETERS_$(1))) $(addprefix --blackbox ,$(PNR_BOXES_$(1))) \
  -o $(PNR_DIR)/$(1)/eq/ref.v --findings $(PNR_DIR)/$(1)/eq/ref.found > $(PNR_DIR)/$(1)/eq/ref.log 2>&1
$(if $(PNR_BOXES_$(1)),$(PYTHON) syn/pnr_glue.py $(call pnr_synth_dir,$(1))/$(1).v $(PNR_DIR)/$(1)/eq/ref.v.boxes $(1) \
  $(PNR_EQ_LIBS) -o $(PNR_DIR)/$(1)/glue.v $(PNR_DIR)/$(1)/wrapper.v)
start=$$(date +%s); status=0; \
$(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  DESIGN_NAME=$(1) WORK_HOME=$(abspath $(PNR_DIR)/$(1)) OPENROAD_EXE=$$(command -v $(PNR_EXE)) \
  SYNTH_NETLIST_FILES=$(abspath $(call pnr_netlist,$(1))) NUM_CORES=$(PNR_CORES) \
  POST_FINAL_REPORT_TCL=$(abspath tools/pnr_report.tcl) finish > $(PNR_DIR)/$(1)/flow.log 2>&1 || status=$$?; \
echo "layout $$status $$(( $$(date +%s) - start ))" > $(PNR_DIR)/$(1)/steps.txt; \
tail -25 $(PNR_DIR)/$(1)/flow.log
$(if $(PNR_BOXES_$(1)),$(PYTHON) syn/pnr_flat.py $(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.v $(PNR_DIR)/$(1)/wrapper.v \
  $(PNR_DIR)/$(1)/eq/ref.v.boxes $(1) $(PNR_EQ_LIBS) -o $(PNR_DIR)/$(1)/eq/net.v,cp $(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.v $(PNR_DIR)/$(1)/eq/net.v)
cp -r $(call pnr_synth_dir,$(1))/stages $(PNR_DIR)/$(1)/eq/stages
golden_x=free; grep -q '^\(x\|undriven\|full_case\|parallel_case\) ' $(PNR_DIR)/$(1)/eq/ref.found && golden_x=dont_care; \
printf '%s\n' "$$pnr_eq_job" | sed "s/@TOP@/$(1)/; s/@GOLDEN_X@/$$golden_x/" \
  $(if $(PNR_BOXES_$(1)),| sed "s#eq/net.v'#eq/synth.v'#; s#eq/report.json#eq/synth_report.json#; s#eq/eqcheck.log#eq/synth_eqcheck.log#") \
  > $(PNR_DIR)/$(1)/$(if $(PNR_BOXES_$(1)),job_synth.yaml,job.yaml)
$(if $(PNR_BOXES_$(1)),sed '$(pnr_unparameter)' $(call pnr_synth_dir,$(1))/$(1).v > $(PNR_DIR)/$(1)/eq/synth.v && \
  printf '%s\n' "$$pnr_eq_job" | sed "s/@TOP@/$(1)/; s/@GOLDEN_X@/free/; s#eq/ref.v'#eq/synth.v'#; /^hints:/d; s/^coarse_cells: true/coarse_cells: false/" \
  > $(PNR_DIR)/$(1)/job.yaml)
cd $(PNR_DIR)/$(1) && start=$$(date +%s) && status=0 && \
$(if $(PNR_BOXES_$(1)),{ $(EQ_EXE) --config job_synth.yaml > eq/synth_run.log 2>&1 || status=$$?; } && tail -1 eq/synth_run.log && \
{ $(EQ_EXE) --config job.yaml > eq/run.log 2>&1 || { code=$$?; [ $$status -ne 0 ] || status=$$code; }; } && ,\
{ $(EQ_EXE) --config job.yaml > eq/run.log 2>&1 || status=$$?; } && )\
echo "eqcheck $$status $$(( $$(date +%s) - start ))" >> steps.txt && tail -1 eq/run.log
$(PYTHON) tools/pnr_check.py $(PNR_DIR)/$(1)
endef

# word-level reference of the module named by the second argument at one
# build, written to the third, for counts of its operators
define synth_reference
$(SYNTH_EXE) ref --top $(2) -f rtl/mkb_$(1).f -o $(3) > $(3).log 2>&1 || { cat $(3).log; exit 1; }
endef

# The synthesized block from unknown values: the kit's cell models with their
# specify blocks off, every net unknown at the start, and the testbench's
# checks of the control outputs after reset. The exit code and the PASS line
# must both be seen.
.PHONY: gate-reset-x
gate-reset-x:
	@test -f $(GATE_NETLIST) || { echo "error: no netlist at $(GATE_NETLIST); run make synth SYNTH_BUILD=$(GATE_BUILD) first" >&2; exit 1; }
	@mkdir -p $(GATE_DIR)
	$(SIM_EXE) sim --top tb_gate_reset --seed $(SEED) --threads $(JOBS) -nospecify --timescale 1ns/1ps $(GATE_DEFINES) \
	  rtl/pkg/mkb_pkg.sv $(GATE_MACROS) $(GATE_CELLS) $(GATE_NETLIST) dv/gate/tb_gate_reset.sv \
	  > $(GATE_DIR)/reset-x.log 2>&1 || { tail -30 $(GATE_DIR)/reset-x.log; exit 1; }
	@tail -5 $(GATE_DIR)/reset-x.log
	@grep -q '^PASS tb_gate_reset' $(GATE_DIR)/reset-x.log

# the gate-level harness run built by the simulator's verilate mode
gate-top-%-cross:
	$(MAKE) --no-print-directory gate-top-$* GATE_VERILATOR="$(SIM_VERILATE)" GATE_TOP_BUILD=$(GATE_DIR)/top-cross
