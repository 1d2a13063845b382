# gate-level runs of the synthesized whole block, outside CI

GATE_BUILD ?= test
GATE_FILELIST := rtl/mkb_$(GATE_BUILD).f
GATE_NETLIST ?= $(BUILD_DIR)/synth/mkb_top-$(GATE_BUILD)/mkb_top.v
GATE_DIR ?= $(BUILD_DIR)/gate-$(GATE_BUILD)
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*_RVT_*.v)) $(GATE_CELL_DIR)/empty.v
GATE_MACROS := $(wildcard rtl/macros/*.sv)
GATE_DEFINES = $(shell grep '^+define+' $(GATE_FILELIST))
GATE_TIMEOUT ?= 3600

$(GATE_NETLIST):
	@echo "error: no netlist at $@; run make synth SYNTH_BUILD=$(GATE_BUILD) first" >&2
	@exit 1

# The netlist keeps only the port of the block, so of the taps only the
# stream tap remains. The model's stream is recorded by a passing run of the
# same test on the RTL and compared with the netlist's stream port.
GATE_TOP_TESTS ?= qpsk
GATE_TOP_BUILD := $(GATE_DIR)/top
GATE_TOP_BIN := $(GATE_TOP_BUILD)/Vmkb_top
GATE_TOP_CFLAGS ?= -O1
GATE_VERILATOR ?= $(VERILATOR)
GATE_VERILATOR_FLAGS := -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --x-assign unique --x-initial unique \
  --output-split 20000 -CFLAGS $(GATE_TOP_CFLAGS) -j $(JOBS)

$(GATE_TOP_BIN): $(GATE_NETLIST) $(TOP_CXX) dv/tb/mkb_stream_taps.sv $(GATE_MACROS)
	@mkdir -p $(GATE_TOP_BUILD)
	$(GATE_VERILATOR) $(GATE_VERILATOR_FLAGS) --cc --exe --build \
	  --top-module mkb_top --Mdir $(GATE_TOP_BUILD) -o Vmkb_top -CFLAGS "$(TOP_CFLAGS)" \
	  $(GATE_DEFINES) rtl/pkg/mkb_pkg.sv $(GATE_MACROS) $(GATE_CELLS) $(GATE_NETLIST) \
	  dv/tb/mkb_stream_taps.sv $(abspath $(TOP_CXX))

.PHONY: gate-top-build $(addprefix gate-top-,$(GATE_TOP_TESTS))
gate-top-build: $(GATE_TOP_BIN)

$(GATE_DIR)/%-seed$(SEED).stream: $(TOP_BIN)
	@mkdir -p $(GATE_DIR)
	$(TOP_BIN) $(VERILATOR_RUN_FLAGS) +verilator+seed+$(SEED) +seed=$(SEED) +test=$(subst -,_,$*) \
	  +stream_record=$@

$(addprefix gate-top-,$(GATE_TOP_TESTS)): gate-top-%: $(GATE_TOP_BIN) $(GATE_DIR)/%-seed$(SEED).stream
	timeout $(GATE_TIMEOUT) $(GATE_TOP_BIN) $(VERILATOR_RUN_FLAGS) +verilator+seed+$(SEED) +seed=$(SEED) \
	  +test=$(subst -,_,$*) +stream_reference=$(GATE_DIR)/$*-seed$(SEED).stream
