SHELL := bash
.DEFAULT_GOAL := ci

-include tools/tools.mk
-include tools/pnr.mk
-include dv/l1/l1.mk
-include dv/system/system.mk
-include dv/dv.mk
-include model/model.mk
-include formal/formal.mk

BUILDS := large small l1_large l1_small
TOP := bxw_top
TOP_l1_large := bxw_l1_top
TOP_l1_small := bxw_l1_top
BUILD_DIR := build
LINT_WAIVERS := dv/lint/verilator.vlt
SLANG_OPTIONS := dv/lint/slang.args
SDC := syn/bxw.sdc

# a variable that a missing fragment should have defined stops its target only
need = $(if $(strip $($(1))),,$(error $(1) is not defined: $(2) is missing))

.PHONY: ci lint elab synth synth-slice synth-l1 pnr gate-synth gate-test gate-xcheck mutants regs-header regs-check $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

# coverage and formal run side by side; the test summary is repeated last, so
# the closing line counts the tests
CI_STEPS := lint test elab coverage formal mutants

ci:
	@mkdir -p $(BUILD_DIR); failed=""; \
	for step in lint test elab; do \
	  echo "== make $$step"; \
	  $(MAKE) --no-print-directory -k $$step 2>&1 | tee $(BUILD_DIR)/ci-$$step.log; \
	  [ $${PIPESTATUS[0]} -eq 0 ] || failed="$$failed $$step"; \
	done; \
	for step in coverage formal; do \
	  ( $(MAKE) --no-print-directory -k $$step > $(BUILD_DIR)/ci-$$step.log 2>&1; \
	    echo $$? > $(BUILD_DIR)/ci-$$step.status ) & \
	done; \
	wait; \
	for step in coverage formal; do \
	  echo "== make $$step"; cat $(BUILD_DIR)/ci-$$step.log; \
	  [ "$$(cat $(BUILD_DIR)/ci-$$step.status 2>/dev/null)" = 0 ] || failed="$$failed $$step"; \
	done; \
	echo "== make mutants"; \
	$(MAKE) --no-print-directory -k mutants 2>&1 | tee $(BUILD_DIR)/ci-mutants.log; \
	[ $${PIPESTATUS[0]} -eq 0 ] || failed="$$failed mutants"; \
	if [ -n "$$failed" ]; then echo "ci: failed:$$failed"; fi; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD_DIR)/ci-test.log | tail -1); \
	if [ -z "$$summary" ]; then echo "ci: the test step printed no summary"; exit 1; fi; \
	[ -z "$$failed" ] || { echo "$$summary"; exit 1; }; \
	echo "ci: $(CI_STEPS) passed"; \
	echo "$$summary"

lint: $(addprefix lint-,$(BUILDS)) regs-check

# the C register header is generated from the register table of the specification
regs-header:
	python3 sw/gen_regs.py

regs-check:
	python3 sw/gen_regs.py --check

$(addprefix lint-,$(BUILDS)): lint-%:
	$(call need,VERILATOR,tools/tools.mk)
	$(call need,SLANG,tools/tools.mk)
	$(VERILATOR) --lint-only -Wall --top-module $(or $(TOP_$*),$(TOP)) $(LINT_WAIVERS) -F rtl/bxw_$*.f
	$(SLANG) -f $(SLANG_OPTIONS) --top $(or $(TOP_$*),$(TOP)) -F rtl/bxw_$*.f

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(call need,ELAB_CHECK,tools/tools.mk)
	$(ELAB_CHECK) --top $(or $(TOP_$*),$(TOP)) $* rtl/bxw_$*.f $(BUILD_DIR)/elab/$*

# the large builds of the slice and of the sm l1, timed against the same clock
# and port delays; each is judged by the estimate of its layout
SYNTH_BLOCKS := slice l1

synth:
	@status=0; $(MAKE) --no-print-directory -k $(addprefix synth-,$(SYNTH_BLOCKS)) || status=1; exit $$status

synth-slice:
	$(call need,SYNTH_RUN,tools/tools.mk)
	$(SYNTH_RUN) rtl/bxw_large.f $(SDC) $(BUILD_DIR)/synth

synth-l1:
	$(call need,SYNTH_RUN,tools/tools.mk)
	$(SYNTH_RUN) --top bxw_l1_top rtl/bxw_l1_large.f $(SDC) $(BUILD_DIR)/synth-l1

# layout of the small builds of the slice and of the sm l1, each whole:
# make pnr BLOCK=l1
PNR_BLOCKS := slice l1
BLOCK ?= $(PNR_BLOCKS)
PNR_JOBS ?= 2
PNR_BUILD := $(BUILD_DIR)/pnr
PNR_TOP_slice := bxw_top
PNR_TOP_l1 := bxw_l1_top
PNR_FILES_slice := rtl/bxw_small.f
PNR_FILES_l1 := rtl/bxw_l1_small.f
PNR_CORES_slice ?= 6
PNR_CORES_l1 ?= 2

pnr:
	@status=0; $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-block-,$(BLOCK)) || status=1; \
	python3 syn/pnr/check.py $(addprefix $(PNR_BUILD)/,$(BLOCK)) || status=1; exit $$status

pnr-block-%:
	$(call need,SYNTH_RUN,tools/tools.mk)
	$(call need,PNR_FLOW,tools/pnr.mk)
	$(call need,PNR_EXE,the router on PATH)
	$(call need,EQUIV_RUN,tools/pnr.mk)
	$(call need,PNR_TOP_$*,a block of PNR_BLOCKS)
	rm -rf $(PNR_BUILD)/$*
	@mkdir -p $(PNR_BUILD)/$*
	@# the routed slack is judged by check.py, so a block that misses in synthesis is still laid out
	$(SYNTH_RUN) --netlist-only --top $(PNR_TOP_$*) --threads $(PNR_CORES_$*) \
	  $(PNR_FILES_$*) $(SDC) $(PNR_BUILD)/$*/synth > $(PNR_BUILD)/$*/synth.out 2>&1 || \
	  { tail -20 $(PNR_BUILD)/$*/synth.out; exit 1; }
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk BLOCK=$* DESIGN_TOP=$(PNR_TOP_$*) NUM_CORES=$(PNR_CORES_$*) \
	  > $(PNR_BUILD)/$*/flow.log 2>&1 || { tail -20 $(PNR_BUILD)/$*/flow.log; exit 1; }
	@# the reset synchronizer drives the clears of the block, so it is proved alone first
	$(EQUIV_RUN) --top $(PNR_TOP_$*) --threads $(PNR_CORES_$*) --hints $(PNR_BUILD)/$*/synth/stages \
	  --apart bxw_reset_sync $(PNR_FILES_$*) $(PNR_BUILD)/$*/results/asap7/$*/base/6_final.v $(PNR_BUILD)/$*/equiv

# gate-level checks on the synthesized small build, with the kit's cell models
# and the macro models of dv/gate
GATE_BUILD := $(BUILD_DIR)/gate
GATE_NETLIST := $(GATE_BUILD)/bxw_top_gates.v
GATE_BIN := $(GATE_BUILD)/sim/Vbxw_tb
GATE_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
GATE_JOBS ?= 3

# the netlist module is renamed, so that the shell with the ports of the RTL
# can take the name the harness expects
gate-synth:
	$(call need,SYNTH_RUN,tools/tools.mk)
	@mkdir -p $(GATE_BUILD)
	@# the gate-level checks are functional; make synth and make pnr judge the timing
	$(SYNTH_RUN) --netlist-only --threads $(GATE_JOBS) rtl/bxw_small.f $(SDC) $(GATE_BUILD)/synth
	sed 's/^module bxw_top(/module bxw_top_gates(/' $(GATE_BUILD)/synth/bxw_top.v > $(GATE_NETLIST)
	@grep -q '^module bxw_top_gates(' $(GATE_NETLIST) || { echo "gate-synth: netlist module not renamed"; exit 1; }

gate-test: gate-synth
	$(call need,GATE_VERILATE,tools/pnr.mk)
	@test -n "$(GATE_CELLS)" || { echo "gate-test: no cell models under $(FLOW_HOME)"; exit 1; }
	rm -rf $(GATE_BUILD)/sim
	$(GATE_VERILATE) -j $(GATE_JOBS) --top-module bxw_top -o Vbxw_tb \
	  -CFLAGS "$(DV_CFLAGS) -DBXW_SMALL" -F dv/gate/gate.f $(GATE_NETLIST) $(GATE_CELLS) \
	  $(addprefix $(DV_HARNESS_DIR)/,$(notdir $(DV_HARNESS))) -Mdir $(GATE_BUILD)/sim \
	  > $(GATE_BUILD)/sim.log 2>&1 || { tail -30 $(GATE_BUILD)/sim.log; exit 1; }
	@# no known issue is accepted at gate level
	python3 dv/run_tests.py --tests dv/gate/tests.txt --known /dev/null --jobs 1 \
	  --logs $(GATE_BUILD)/logs --build small=$(GATE_BIN)

gate-xcheck: gate-synth
	$(call need,GATE_SIM,tools/pnr.mk)
	@test -n "$(GATE_CELLS)" || { echo "gate-xcheck: no cell models under $(FLOW_HOME)"; exit 1; }
	$(GATE_SIM) -F dv/gate/gate.f $(GATE_NETLIST) $(GATE_CELLS) dv/gate/bxw_gate_xcheck_tb.sv \
	  --top bxw_gate_xcheck_tb --seed 1 > $(GATE_BUILD)/xcheck.log 2>&1; status=$$?; \
	  tail -20 $(GATE_BUILD)/xcheck.log; \
	  grep -q '^PASS: x check' $(GATE_BUILD)/xcheck.log || status=1; exit $$status

# MUTANT_ARGS may limit the parallel builds, as in --jobs 2
mutants:
	python3 dv/mutants/run.py --joined --out $(BUILD_DIR)/mutants $(MUTANT_ARGS)

ifeq ($(wildcard dv/dv.mk),)
.PHONY: test
test:
	@echo "test: dv/dv.mk is missing"; exit 1
endif

ifeq ($(wildcard model/model.mk),)
.PHONY: model
model:
	@echo "model: model/model.mk is missing"; exit 1
endif

ifeq ($(wildcard formal/formal.mk),)
.PHONY: formal
formal:
	@echo "formal: formal/formal.mk is missing"; exit 1
endif
