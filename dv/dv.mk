DV_BUILD ?= build/dv
DV_JOBS ?= $(shell nproc)
DV_TOOL ?= $(SIM_VERILATE)
DV_SOURCES_LARGE ?= -F rtl/bxw_large.f
DV_SOURCES_SMALL ?= -F rtl/bxw_small.f
DV_TESTS ?= dv/tests/tests.txt
DV_KNOWN ?= dv/tests/known_issues.txt
DV_RUN_ARGS ?=
DV_UNITS ?= dv/unit/units.txt
DV_UNIT_BUILDS ?= large small
DV_UNIT_COMMAND ?= $(SIM_UNIT)
DV_EXTRA_VFLAGS ?=
DV_EXTRA_SOURCES ?=
# testbench probes bound into the rtl, read by the harness
DV_PROBE_SOURCES := $(wildcard dv/probe/*.sv)
DV_COVER_BUILD ?= $(DV_BUILD)/coverage
# Verilator 5.052 joins the model into one file per build job, and puts every coverage point of the
# large build into one function that took over twenty minutes to compile at -O1. The
# coverage build therefore keeps the files apart, builds that function without optimization and
# the rest at -O1.
DV_COVER_VFLAGS ?= --coverage-line --coverage-user --output-groups 0 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0
DV_COVER_OPT ?=
DV_COVER_SOURCES ?= $(wildcard dv/coverage/bxw_cover_*.sv)
DV_L1_COVER_SOURCES ?= $(wildcard dv/coverage/l1/*.sv)
DV_COVER_EXCLUSIONS ?= dv/coverage/exclusions.txt
DV_LOGS ?= $(DV_BUILD)/logs
VERILATOR_COVERAGE ?= $(VERILATOR)_coverage

DV_HARNESS := $(wildcard dv/harness/*.cpp)
DV_HEADERS := $(wildcard dv/harness/*.h)
# a copy of the tree may name the harness of another copy, so that its model reuses the harness objects
DV_HARNESS_DIR ?= $(CURDIR)/dv/harness
DV_RTL := $(wildcard rtl/*.sv rtl/common/*.sv rtl/*.f)
DV_OPT ?= -O2
DV_CFLAGS := -std=c++17 $(DV_OPT) -I$(DV_HARNESS_DIR)
DV_VFLAGS := --cc --exe --build --assert --x-initial unique --x-assign unique -O2 \
  -Wno-fatal -Wno-lint -Wno-style --top-module bxw_top -o Vbxw_tb $(DV_EXTRA_VFLAGS)

DV_LARGE_BIN := $(DV_BUILD)/large/Vbxw_tb
DV_SMALL_BIN := $(DV_BUILD)/small/Vbxw_tb

# a failed build must not leave an older binary behind
$(DV_LARGE_BIN): $(DV_HARNESS) $(DV_HEADERS) $(DV_RTL) $(DV_EXTRA_SOURCES) $(DV_PROBE_SOURCES) dv/dv.mk
	@test -n "$(DV_TOOL)" || { echo "dv: no simulator command, include tools/tools.mk"; exit 1; }
	@rm -f $@
	$(DV_TOOL) $(DV_VFLAGS) -j $(DV_JOBS) -CFLAGS "$(DV_CFLAGS)" $(DV_SOURCES_LARGE) $(DV_EXTRA_SOURCES) $(DV_PROBE_SOURCES) \
	  $(addprefix $(DV_HARNESS_DIR)/,$(notdir $(DV_HARNESS))) -Mdir $(DV_BUILD)/large > $(DV_BUILD)/large.log 2>&1 || \
	  { tail -30 $(DV_BUILD)/large.log; exit 1; }

$(DV_SMALL_BIN): $(DV_HARNESS) $(DV_HEADERS) $(DV_RTL) $(DV_EXTRA_SOURCES) $(DV_PROBE_SOURCES) dv/dv.mk
	@test -n "$(DV_TOOL)" || { echo "dv: no simulator command, include tools/tools.mk"; exit 1; }
	@rm -f $@
	$(DV_TOOL) $(DV_VFLAGS) -j $(DV_JOBS) -CFLAGS "$(DV_CFLAGS) -DBXW_SMALL" $(DV_SOURCES_SMALL) $(DV_EXTRA_SOURCES) $(DV_PROBE_SOURCES) \
	  $(addprefix $(DV_HARNESS_DIR)/,$(notdir $(DV_HARNESS))) -Mdir $(DV_BUILD)/small > $(DV_BUILD)/small.log 2>&1 || \
	  { tail -30 $(DV_BUILD)/small.log; exit 1; }

$(DV_BUILD):
	@mkdir -p $@

$(DV_LARGE_BIN) $(DV_SMALL_BIN): | $(DV_BUILD)

.PHONY: test test-large test-small test-units-large test-units-small dv-binaries test-verilator coverage

dv-binaries: $(DV_LARGE_BIN) $(DV_SMALL_BIN)

DV_RUNNER = python3 dv/run_tests.py --known $(DV_KNOWN) --jobs $(DV_JOBS) --logs $(DV_LOGS) \
  --units $(DV_UNITS) --unit-command "$(DV_UNIT_COMMAND)" $(DV_RUN_ARGS)

# the sm l1's own suite and the system suite run in the same call as the slice's
DV_SUITES = --suite $(L1_TESTS) l1_large=$(L1_LARGE_BIN) l1_small=$(L1_SMALL_BIN) \
  --suite $(SYSTEM_TESTS) system=$(SYSTEM_BIN) --known $(L1_KNOWN) --known $(SYSTEM_KNOWN)

.PHONY: dv-suite-binaries
dv-suite-binaries: $(L1_LARGE_BIN) $(L1_SMALL_BIN) $(SYSTEM_BIN)

# the runner reports a build that failed as failed tests
test:
	$(call need,L1_TESTS,dv/l1/l1.mk)
	$(call need,SYSTEM_TESTS,dv/system/system.mk)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j2 DV_JOBS=$$(( $(DV_JOBS) / 2 + 1 )) \
	  dv-binaries dv-suite-binaries || true
	@$(DV_RUNNER) --tests $(DV_TESTS) --build large=$(DV_LARGE_BIN) --build small=$(DV_SMALL_BIN) \
	  $(DV_SUITES) $(addprefix --unit-build ,$(DV_UNIT_BUILDS))

test-large:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory $(DV_LARGE_BIN) || true
	@$(DV_RUNNER) --tests $(DV_TESTS) --build large=$(DV_LARGE_BIN) $(addprefix --unit-build ,$(filter large,$(DV_UNIT_BUILDS)))

test-small:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory $(DV_SMALL_BIN) || true
	@$(DV_RUNNER) --tests $(DV_TESTS) --build small=$(DV_SMALL_BIN) $(addprefix --unit-build ,$(filter small,$(DV_UNIT_BUILDS)))

# unit benches alone, without the top-level models
test-units-large test-units-small: test-units-%:
	@$(DV_RUNNER) --unit-build $*

# the same harness under plain verilator, for coverage builds
test-verilator:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory DV_TOOL="$(VERILATOR)" DV_BUILD=$(DV_BUILD)/verilator \
	  DV_UNIT_BUILDS= test

coverage: DV_LOGS = $(DV_COVER_BUILD)/logs
coverage:
	@command -v $(VERILATOR) > /dev/null && command -v $(VERILATOR_COVERAGE) > /dev/null || \
	  { echo "coverage: $(VERILATOR) or $(VERILATOR_COVERAGE) is missing"; exit 1; }
	$(call need,L1_TESTS,dv/l1/l1.mk)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -j2 DV_JOBS=$$(( $(DV_JOBS) / 2 + 1 )) \
	  DV_TOOL="$(VERILATOR)" DV_BUILD=$(DV_COVER_BUILD) DV_EXTRA_VFLAGS="$(DV_COVER_VFLAGS)" DV_OPT=$(DV_COVER_OPT) \
	  DV_EXTRA_SOURCES="$(DV_COVER_SOURCES)" L1_TOOL="$(VERILATOR)" L1_BUILD=$(DV_COVER_BUILD)/l1 \
	  L1_EXTRA_VFLAGS="$(DV_COVER_VFLAGS)" L1_OPT=$(DV_COVER_OPT) L1_EXTRA_SOURCES="$(DV_L1_COVER_SOURCES)" \
	  dv-binaries l1-binaries
	@rm -rf $(DV_COVER_BUILD)/data && mkdir -p $(DV_COVER_BUILD)/data
	@BXW_COVERAGE_DIR=$(DV_COVER_BUILD)/data $(DV_RUNNER) --tests $(DV_TESTS) \
	  --build large=$(DV_COVER_BUILD)/large/Vbxw_tb --build small=$(DV_COVER_BUILD)/small/Vbxw_tb \
	  --suite $(L1_TESTS) l1_large=$(DV_COVER_BUILD)/l1/large/Vbxw_l1_tb l1_small=$(DV_COVER_BUILD)/l1/small/Vbxw_l1_tb \
	  --known $(L1_KNOWN)
	@status=0; \
	python3 dv/coverage/report.py --data $(DV_COVER_BUILD)/data --tests $(DV_TESTS) --known $(DV_KNOWN) \
	  --exclusions $(DV_COVER_EXCLUSIONS) --verilator-coverage $(VERILATOR_COVERAGE) $(DV_COVER_ARGS) || status=1; \
	python3 dv/coverage/report.py --data $(DV_COVER_BUILD)/data --tests $(L1_TESTS) --known $(L1_KNOWN) \
	  --builds l1_large l1_small --sources 'rtl/l1/*.sv' --points 'cp_l1_\w+' \
	  --exclusions $(DV_COVER_EXCLUSIONS) --verilator-coverage $(VERILATOR_COVERAGE) $(DV_COVER_ARGS) || status=1; \
	exit $$status

# one build of the sm l1's own suite, as the mutant runner calls it with its own lists
.PHONY: test-l1_large test-l1_small
test-l1_large test-l1_small: test-l1_%:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory $(L1_BUILD)/$*/Vbxw_l1_tb || true
	@python3 dv/run_tests.py --known $(DV_KNOWN) --jobs $(DV_JOBS) --logs $(DV_LOGS) $(DV_RUN_ARGS) \
	  --suite $(DV_TESTS) l1_$*=$(L1_BUILD)/$*/Vbxw_l1_tb
