PNR_TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# layout: the stock flow of OpenROAD-flow-scripts with the router in place of openroad.
# The flow is started without the caller's make flags, because its stages race under -j.
FLOW_HOME ?= /opt/orfs/flow
PNR_EXE := $(shell command -v $(PNR))
PNR_FLOW ?= env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  OPENROAD_EXE=$(PNR_EXE)

# equivalence of a routed netlist: EQUIV_RUN --top T [--parameter P=V] FILE_LIST NETLIST OUT_DIR
EQUIV_RUN ?= python3 $(PNR_TOOLS_DIR)/equiv_job.py --synth-tool "$(SYNTH)" --equiv-tool "$(EQUIV)"

# gate-level simulation of the synthesized small build
GATE_VERILATE ?= $(SIM_VERILATE) --cc --exe --build --x-initial unique --x-assign unique -O2 \
  -Wno-fatal -Wno-lint -Wno-style
GATE_SIM ?= $(SIM) -nospecify
