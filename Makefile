# Loughor-DSP build, lint and test entry points

BUILD    ?= build
JOBS     ?= $(shell nproc)
CORE_F   := rtl/ldsp_core.f
TB_F     := dv/ldsp_tb.f
TOP      := ldsp_core
export BUILD JOBS

.PHONY: all ci lint lint-verilator lint-slang elab test test-unit test-top coverage formal mutants model \
	synth tmr-netlist gate-sim pnr pnr-place-timing campaign clean

all: lint test elab

# everything CI runs, with the closing count
ci:
	bash dv/scripts/ci.sh

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) -f $(CORE_F) -f rtl/ldsp_lint.f

lint-slang:
	slang --top $(TOP) -f $(CORE_F) syn/ldsp_macros_bb.v --error-limit=20

# ELABORATION
# Yosys recurses deeply on the flattened core and its threads take their stack
# size from the limit, so the limit is raised for it.
elab:
	mkdir -p $(BUILD)/elab
	ulimit -s 65536 && yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# SIMULATION
test: test-unit test-top

test-unit:
	bash dv/scripts/run_suite.sh unit

test-top:
	bash dv/scripts/run_suite.sh top

# COVERAGE AND PROOFS
coverage:
	bash dv/scripts/coverage.sh

formal:
	bash dv/scripts/formal.sh

mutants:
	bash dv/scripts/mutants.sh run

# OUTSIDE CI
model:
	bash model/run.sh $(BUILD)/model

synth:
	bash syn/synth.sh $(BUILD)/synth

# Store-buffer flag triplication on the SG13G2 netlist of make synth
tmr-netlist:
	sh dv/unit/tmr/run.sh $(BUILD)/unit $(BUILD)/synth/ldsp_core_syn.v

# Reset from X in Icarus and top-level tests in Verilator, on the netlist of make synth
GATE_TESTS ?= kernel_dot kernel_fir kernel_fft
gate-sim:
	bash dv/gate/gate_sim.sh $(BUILD)/gate $(BUILD)/synth/ldsp_core_syn.v $(GATE_TESTS)

# Layout with OpenROAD-flow-scripts, in the build folder; PNR_TARGET picks the last
# stage, and PNR_NETLIST starts from a netlist of make synth instead of the flow's synthesis
PNR_TARGET ?= finish
PNR_NETLIST ?=
pnr:
	mkdir -p $(BUILD)/pnr
	$(MAKE) -C $(BUILD)/pnr -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(abspath $(BUILD))/pnr NUM_CORES=$(JOBS) \
	  $(if $(PNR_NETLIST),SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST))) $(PNR_TARGET)

# Timing of the placed and repaired core (flow stage 3_4) with placement parasitics
pnr-place-timing:
	$(MAKE) -C $(BUILD)/pnr -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(abspath $(BUILD))/pnr NUM_CORES=$(JOBS) run \
	  RUN_SCRIPT=$(CURDIR)/syn/place_timing.tcl RUN_LOG_NAME_STEM=3_4_place_timing

# RUNS single-bit upsets on fixed seeds, from FIRST
RUNS  ?= 1000
FIRST ?= 1
campaign:
	bash dv/scripts/campaign.sh $(RUNS) $(FIRST)

clean:
	rm -rf $(BUILD)
