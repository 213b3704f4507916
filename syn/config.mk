# One OpenROAD flow configuration for every unit, run through scripts/pnr.sh
export PLATFORM = asap7
export DESIGN_NICKNAME = akm
export DESIGN_NAME = $(UNIT)

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(shell cat $(SYN_FILE_LIST))
AKM_DEFINES ?= -D AKM_CFG_REDUCED -D AKM_ASAP7_MACROS
export VERILOG_DEFINES = $(AKM_DEFINES)
export SDC_FILE = $(REPO_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 40

# The regulator sits on every request bus of the four ports, so its pins,
# not its cells, set the die size
ifeq ($(UNIT),akm_ingress_regulator_pnr)
export CORE_UTILIZATION = 6
endif
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export SKIP_INCREMENTAL_REPAIR = 1

# Units carry thousands of pins, so pins go on two layer pairs
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Per-corner slack for scripts/pnr_report.py
export POST_SYNTH_TCL = $(REPO_ROOT)/syn/post_synth.tcl
export POST_FINAL_REPORT_TCL = $(REPO_ROOT)/syn/post_finish.tcl
