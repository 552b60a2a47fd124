ifeq ($(strip $(BLOCK)),)
$(error BLOCK is not set, as in BLOCK=l1)
endif
ifeq ($(strip $(DESIGN_TOP)),)
$(error DESIGN_TOP is not set, as in DESIGN_TOP=bxw_l1_top)
endif

PNR_CONFIG_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PROJECT_DIR := $(abspath $(PNR_CONFIG_DIR)/../..)

export PLATFORM = asap7
export DESIGN_NAME = $(DESIGN_TOP)
export DESIGN_NICKNAME = $(BLOCK)
export WORK_HOME = $(PROJECT_DIR)/build/pnr/$(BLOCK)

# the netlist of synthesis stands in for the flow's own
export SYNTH_NETLIST_FILES = $(WORK_HOME)/synth/$(DESIGN_TOP).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PROJECT_DIR)/syn/bxw.sdc

# ram macros that the wrappers placed in this block
PNR_MACROS := $(sort $(shell grep -ohE '^ *(fakeram7|fakeregfile)_[0-9]+x[0-9]+ ' $(SYNTH_NETLIST_FILES) 2>/dev/null))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 45
export PLACE_DENSITY_LB_ADDON ?= 0.10
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN ?= 10
export HOLD_SLACK_MARGIN ?= 20

# port delays from the clock tree, and the repair after it
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PNR_CONFIG_DIR)/port_reference.tcl

# per-corner slack, cell count and unrouted nets for the check script
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/final_checks.tcl
