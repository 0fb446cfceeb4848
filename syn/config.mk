export PLATFORM = ihp-sg13g2

# UNIT names the module laid out, ldsp_core for the whole core.
UNIT ?= ldsp_core
export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# REPOSITORY PATHS
# Sources are found from this file's folder, so the flow can run from any build folder.
ifndef LDSP_ROOT
  LDSP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif
LDSP_SRAM  = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
LDSP_MACROS = RM_IHPSG13_1P_1024x64_c2_bm_bist \
              RM_IHPSG13_1P_1024x16_c2_bm_bist \
              RM_IHPSG13_1P_1024x32_c2_bm_bist \
              RM_IHPSG13_1P_1024x8_c2_bm_bist

export VERILOG_FILES = $(addprefix $(LDSP_ROOT)/,$(shell grep -v '^+' $(LDSP_ROOT)/rtl/ldsp_core.f))
export VERILOG_INCLUDE_DIRS = $(LDSP_ROOT)/rtl/include
ifeq ($(UNIT),ldsp_core)
  export SDC_FILE = $(LDSP_ROOT)/syn/ldsp_core.sdc
else
  export SDC_FILE = $(LDSP_ROOT)/syn/ldsp_unit.sdc
endif

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# SRAM MACROS
export ADDITIONAL_LEFS = $(foreach m,$(LDSP_MACROS),$(LDSP_SRAM)/lef/$(m).lef)
export ADDITIONAL_GDS  = $(foreach m,$(LDSP_MACROS),$(LDSP_SRAM)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(LDSP_MACROS),$(LDSP_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(LDSP_MACROS),$(LDSP_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(LDSP_MACROS),$(LDSP_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)
export CORNERS = slow fast

# FLOORPLAN
# A unit without macros is sized from its synthesized area. The power ring
# needs a core of at least 100 um, so the smallest units get a fixed die.
LDSP_MACRO_UNITS = ldsp_core ldsp_dtcm ldsp_ptcm
LDSP_SMALL_UNITS = ldsp_sync ldsp_repair ldsp_inject
ifeq ($(UNIT),ldsp_core)
  # 38 macros take about 4 mm2 with their halos and the logic about twice that.
  export DIE_AREA  ?= 0 0 4500 4500
  export CORE_AREA ?= 20 20 4480 4480
else ifeq ($(UNIT),ldsp_dtcm)
  # 32 macros of 3.0 mm2 and their halos, with the bank logic beside them
  export DIE_AREA  ?= 0 0 2400 2400
  export CORE_AREA ?= 20 20 2380 2380
else ifeq ($(UNIT),ldsp_ptcm)
  # Six macros of 1.2 mm2, four of them 784 um wide
  export DIE_AREA  ?= 0 0 1800 1800
  export CORE_AREA ?= 20 20 1780 1780
else ifneq ($(filter $(UNIT),$(LDSP_SMALL_UNITS)),)
  export DIE_AREA  ?= 0 0 160 160
  export CORE_AREA ?= 20 20 140 140
else
  export CORE_UTILIZATION ?= 40
  export CORE_ASPECT_RATIO ?= 1
  export CORE_MARGIN ?= 20
endif
ifneq ($(filter $(UNIT),$(LDSP_MACRO_UNITS)),)
  export PDN_TCL = $(LDSP_ROOT)/syn/ldsp_pdn.tcl
  export MACRO_PLACE_HALO = 20 20
endif

# The netlist is not placed yet, so a timing repair at floorplan would size
# against wire-load models. ABC buffers are removed instead.
export REMOVE_ABC_BUFFERS = 1

# PLACEMENT
# The whole core is placed for congestion alone, to keep its run short.
ifeq ($(UNIT),ldsp_core)
  export PLACE_DENSITY ?= 0.55
  export GPL_TIMING_DRIVEN ?= 0
else
  export PLACE_DENSITY ?= 0.60
  export GPL_TIMING_DRIVEN ?= 1
endif
export GPL_ROUTABILITY_DRIVEN ?= 1

# TIMING REPAIR
# A unit run repairs hold after clock tree synthesis against its own port
# budgets, so it takes a small margin. The whole core is repaired before its
# clock tree and keeps a larger one.
ifeq ($(UNIT),ldsp_core)
  export HOLD_SLACK_MARGIN = 0.2
else
  export HOLD_SLACK_MARGIN = 0.05
endif
export SETUP_SLACK_MARGIN = 0.0
export TNS_END_PERCENT = 100

ifneq ($(UNIT),ldsp_core)
  export PRE_CTS_TCL = $(LDSP_ROOT)/syn/ldsp_repair.tcl
  export PRE_GLOBAL_ROUTE_TCL = $(LDSP_ROOT)/syn/ldsp_repair.tcl
endif

# REPORTS
export POST_FINAL_REPORT_TCL = $(LDSP_ROOT)/syn/ldsp_signoff.tcl
