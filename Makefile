SHELL := bash
.DEFAULT_GOAL := ci

-include tools/tools.mk
-include dv/dv.mk
-include model/model.mk

BUILDS := large small
TOP := bxw_top
BUILD_DIR := build
LINT_WAIVERS := dv/lint/verilator.vlt
SLANG_OPTIONS := dv/lint/slang.args
SDC := syn/bxw.sdc

# a variable that a missing fragment should have defined stops its target only
need = $(if $(strip $($(1))),,$(error $(1) is not defined: $(2) is missing))

.PHONY: ci lint elab synth mutants regs-header regs-check $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

# the test summary is repeated last, so the closing line counts the tests
ci:
	@mkdir -p $(BUILD_DIR); failed=""; \
	for step in lint test elab mutants; do \
	  echo "== make $$step"; \
	  $(MAKE) --no-print-directory -k $$step 2>&1 | tee $(BUILD_DIR)/ci-$$step.log; \
	  [ $${PIPESTATUS[0]} -eq 0 ] || failed="$$failed $$step"; \
	done; \
	if [ -n "$$failed" ]; then echo "ci: failed:$$failed"; fi; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD_DIR)/ci-test.log | tail -1); \
	if [ -z "$$summary" ]; then echo "ci: the test step printed no summary"; exit 1; fi; \
	[ -z "$$failed" ] || { echo "$$summary"; exit 1; }; \
	echo "ci: lint test elab mutants passed"; \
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
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -F rtl/bxw_$*.f
	$(SLANG) -f $(SLANG_OPTIONS) --top $(TOP) -F rtl/bxw_$*.f

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(call need,ELAB_CHECK,tools/tools.mk)
	$(ELAB_CHECK) $* rtl/bxw_$*.f $(BUILD_DIR)/elab/$*

synth:
	$(call need,SYNTH_RUN,tools/tools.mk)
	$(SYNTH_RUN) rtl/bxw_large.f $(SDC) $(BUILD_DIR)/synth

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
