# Loughor-DSP build, lint and test entry points

BUILD    ?= build
JOBS     ?= $(shell nproc)
CORE_F   := rtl/ldsp_core.f
TB_F     := dv/ldsp_tb.f
TOP      := ldsp_core
export BUILD JOBS

.PHONY: all ci lint lint-verilator lint-slang elab test test-unit test-top coverage formal mutants model \
	synth unit-timing tmr-netlist gate-sim pnr pnr-report pnr-place-timing campaign clean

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

# Slow-corner timing of one module with the unit port budgets
UNIT ?=
unit-timing:
	$(if $(UNIT),,$(error UNIT must name a module, for example UNIT=ldsp_lsu))
	bash syn/unit_timing.sh . $(UNIT) $(BUILD)/unit_timing/$(UNIT)

# Store-buffer flag triplication on the SG13G2 netlist of make synth
tmr-netlist:
	sh dv/unit/tmr/run.sh $(BUILD)/unit $(BUILD)/synth/ldsp_core_syn.v

# Reset from X in Icarus and top-level tests in Verilator, on the netlist of make synth
GATE_TESTS ?= kernel_dot kernel_fir kernel_fft
gate-sim:
	bash dv/gate/gate_sim.sh $(BUILD)/gate $(BUILD)/synth/ldsp_core_syn.v $(GATE_TESTS)

# LAYOUT
# Each top-level unit of the core is one flow run from syn/config.mk, one after
# the other. UNIT picks one run (ldsp_core for the whole core), PNR_TARGET the
# last flow stage, and PNR_NETLIST starts from a netlist of make synth.
PNR_UNITS := ldsp_fetch ldsp_ptcm ldsp_decode ldsp_issue ldsp_scalar ldsp_srf ldsp_vrf ldsp_acc \
	ldsp_vmac ldsp_valu ldsp_lsu ldsp_dtcm ldsp_commit ldsp_errctl ldsp_repair ldsp_scrub ldsp_inject \
	ldsp_apb ldsp_axi ldsp_sync
PNR_TARGET ?= finish
PNR_NETLIST ?=
PNR_FLOW = $(MAKE) -C $(BUILD)/pnr -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(abspath $(BUILD))/pnr NUM_CORES=$(JOBS)
pnr:
	mkdir -p $(BUILD)/pnr
	for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  $(PNR_FLOW) UNIT=$$unit $(if $(PNR_NETLIST),SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST))) \
	    $(PNR_TARGET) || exit 1; \
	done
	$(if $(filter finish,$(PNR_TARGET)),python3 syn/pnr_report.py $(BUILD)/pnr $(or $(UNIT),$(PNR_UNITS)))

# Figures of finished layout runs, failing on any missing report
pnr-report:
	python3 syn/pnr_report.py $(BUILD)/pnr $(or $(UNIT),$(PNR_UNITS))

# Timing of the placed and repaired core (flow stage 3_4) with placement parasitics
pnr-place-timing:
	$(PNR_FLOW) UNIT=ldsp_core run RUN_SCRIPT=$(CURDIR)/syn/place_timing.tcl \
	  RUN_LOG_NAME_STEM=3_4_place_timing

# RUNS single-bit upsets on fixed seeds, from FIRST
RUNS  ?= 1000
FIRST ?= 1
campaign:
	bash dv/scripts/campaign.sh $(RUNS) $(FIRST)

clean:
	rm -rf $(BUILD)
