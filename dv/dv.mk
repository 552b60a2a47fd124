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

DV_HARNESS := $(wildcard dv/harness/*.cpp)
DV_HEADERS := $(wildcard dv/harness/*.h)
# a copy of the tree may name the harness of another copy, so that its model reuses the harness objects
DV_HARNESS_DIR ?= $(CURDIR)/dv/harness
DV_RTL := $(wildcard rtl/*.sv rtl/common/*.sv rtl/*.f)
DV_CFLAGS := -std=c++17 -O2 -I$(DV_HARNESS_DIR)
DV_VFLAGS := --cc --exe --build --assert --x-initial unique --x-assign unique -O2 \
  -Wno-fatal -Wno-lint -Wno-style --top-module bxw_top -o Vbxw_tb

DV_LARGE_BIN := $(DV_BUILD)/large/Vbxw_tb
DV_SMALL_BIN := $(DV_BUILD)/small/Vbxw_tb

# a failed build must not leave an older binary behind
$(DV_LARGE_BIN): $(DV_HARNESS) $(DV_HEADERS) $(DV_RTL) dv/dv.mk
	@test -n "$(DV_TOOL)" || { echo "dv: no simulator command, include tools/tools.mk"; exit 1; }
	@rm -f $@
	$(DV_TOOL) $(DV_VFLAGS) -j $(DV_JOBS) -CFLAGS "$(DV_CFLAGS)" $(DV_SOURCES_LARGE) \
	  $(addprefix $(DV_HARNESS_DIR)/,$(notdir $(DV_HARNESS))) -Mdir $(DV_BUILD)/large > $(DV_BUILD)/large.log 2>&1 || \
	  { tail -30 $(DV_BUILD)/large.log; exit 1; }

$(DV_SMALL_BIN): $(DV_HARNESS) $(DV_HEADERS) $(DV_RTL) dv/dv.mk
	@test -n "$(DV_TOOL)" || { echo "dv: no simulator command, include tools/tools.mk"; exit 1; }
	@rm -f $@
	$(DV_TOOL) $(DV_VFLAGS) -j $(DV_JOBS) -CFLAGS "$(DV_CFLAGS) -DBXW_SMALL" $(DV_SOURCES_SMALL) \
	  $(addprefix $(DV_HARNESS_DIR)/,$(notdir $(DV_HARNESS))) -Mdir $(DV_BUILD)/small > $(DV_BUILD)/small.log 2>&1 || \
	  { tail -30 $(DV_BUILD)/small.log; exit 1; }

$(DV_BUILD):
	@mkdir -p $@

$(DV_LARGE_BIN) $(DV_SMALL_BIN): | $(DV_BUILD)

.PHONY: test test-large test-small test-units-large test-units-small dv-binaries test-verilator

dv-binaries: $(DV_LARGE_BIN) $(DV_SMALL_BIN)

DV_RUNNER = python3 dv/run_tests.py --known $(DV_KNOWN) --jobs $(DV_JOBS) --logs $(DV_BUILD)/logs \
  --units $(DV_UNITS) --unit-command "$(DV_UNIT_COMMAND)" $(DV_RUN_ARGS)

# the runner reports a build that failed as failed tests
test:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j2 DV_JOBS=$$(( $(DV_JOBS) / 2 + 1 )) dv-binaries || true
	@$(DV_RUNNER) --tests $(DV_TESTS) --build large=$(DV_LARGE_BIN) --build small=$(DV_SMALL_BIN) \
	  $(addprefix --unit-build ,$(DV_UNIT_BUILDS))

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
