TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# simulation
SIM_VERILATE ?= poppy verilate
SIM ?= poppy sim

# one unit testbench run; the test runner fills in the braces
SIM_UNIT ?= $(SIM) {defines} {sources} --top {top} --seed {seed}

# open tools
VERILATOR ?= verilator
SLANG ?= slang

# synthesis, layout and equivalence
SYNTH ?= gatesyn
PNR ?= laypnr
EQUIV ?= eqcheck

# elaboration check: ELAB_CHECK BUILD FILE_LIST OUT_DIR
ELAB_CHECK ?= python3 $(TOOLS_DIR)/gate_flow.py --tool "$(SYNTH)" elab

# synthesis of one build: SYNTH_RUN FILE_LIST SDC OUT_DIR
SYNTH_RUN ?= python3 $(TOOLS_DIR)/gate_flow.py --tool "$(SYNTH)" synth --script $(TOOLS_DIR)/synth.tcl
