# run alone, the fragment takes the tool commands itself
ifndef SIM_VERILATE
-include tools/tools.mk
endif

L1_BUILD ?= build/l1-verify
L1_JOBS ?= 2
L1_TOOL ?= $(SIM_VERILATE)
L1_SOURCES_LARGE ?= -F rtl/bxw_l1_large.f
L1_SOURCES_SMALL ?= -F rtl/bxw_l1_small.f
L1_TESTS ?= dv/l1/tests.txt
L1_KNOWN ?= dv/l1/known_issues.txt
L1_LOGS ?= $(L1_BUILD)/logs
L1_RUN_ARGS ?=
L1_EXTRA_VFLAGS ?=
L1_EXTRA_SOURCES ?=
L1_OPT ?= -O2

L1_HARNESS := $(wildcard dv/l1/*.cpp) dv/harness/config.cpp
L1_HEADERS := $(wildcard dv/l1/*.h) dv/harness/bits.h dv/harness/config.h dv/harness/log.h dv/harness/rng.h
L1_RTL := $(wildcard rtl/l1/*.sv rtl/common/*.sv rtl/bxw_l1_*.f)
L1_CFLAGS := -std=c++17 $(L1_OPT) -I$(CURDIR)/dv/l1 -I$(CURDIR)/dv/harness
L1_VFLAGS := --cc --exe --build --assert --x-initial unique --x-assign unique -O2 \
  -Wno-fatal -Wno-lint -Wno-style --top-module bxw_l1_top -o Vbxw_l1_tb $(L1_EXTRA_VFLAGS)

L1_LARGE_BIN := $(L1_BUILD)/large/Vbxw_l1_tb
L1_SMALL_BIN := $(L1_BUILD)/small/Vbxw_l1_tb

# a failed build leaves no binary, so the runner reports it
$(L1_LARGE_BIN): $(L1_HARNESS) $(L1_HEADERS) $(L1_RTL) $(L1_EXTRA_SOURCES) dv/l1/l1.mk
	@test -n "$(L1_TOOL)" || { echo "l1: no simulator command, include tools/tools.mk"; exit 1; }
	@mkdir -p $(L1_BUILD) && rm -f $@
	$(L1_TOOL) $(L1_VFLAGS) -j $(L1_JOBS) -CFLAGS "$(L1_CFLAGS)" $(L1_SOURCES_LARGE) $(L1_EXTRA_SOURCES) \
	  $(addprefix $(CURDIR)/,$(L1_HARNESS)) -Mdir $(L1_BUILD)/large > $(L1_BUILD)/large.log 2>&1 || \
	  { tail -30 $(L1_BUILD)/large.log; exit 1; }

$(L1_SMALL_BIN): $(L1_HARNESS) $(L1_HEADERS) $(L1_RTL) $(L1_EXTRA_SOURCES) dv/l1/l1.mk
	@test -n "$(L1_TOOL)" || { echo "l1: no simulator command, include tools/tools.mk"; exit 1; }
	@mkdir -p $(L1_BUILD) && rm -f $@
	$(L1_TOOL) $(L1_VFLAGS) -j $(L1_JOBS) -CFLAGS "$(L1_CFLAGS) -DBXW_SMALL" $(L1_SOURCES_SMALL) \
	  $(L1_EXTRA_SOURCES) $(addprefix $(CURDIR)/,$(L1_HARNESS)) -Mdir $(L1_BUILD)/small > $(L1_BUILD)/small.log 2>&1 || \
	  { tail -30 $(L1_BUILD)/small.log; exit 1; }

.PHONY: l1-binaries test-l1 test-l1-large test-l1-small test-l1-verilator

l1-binaries: $(L1_LARGE_BIN) $(L1_SMALL_BIN)

L1_RUNNER = python3 dv/run_tests.py --known $(L1_KNOWN) --jobs $(L1_JOBS) --logs $(L1_LOGS) --tests $(L1_TESTS) \
  $(L1_RUN_ARGS)

test-l1:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j2 L1_JOBS=1 l1-binaries || true
	@$(L1_RUNNER) --build l1_large=$(L1_LARGE_BIN) --build l1_small=$(L1_SMALL_BIN)

test-l1-large test-l1-small: test-l1-%:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory $(L1_BUILD)/$*/Vbxw_l1_tb || true
	@$(L1_RUNNER) --build l1_$*=$(L1_BUILD)/$*/Vbxw_l1_tb

# the same harness under plain verilator, for coverage builds
test-l1-verilator:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory L1_TOOL="$(VERILATOR)" \
	  L1_BUILD=$(L1_BUILD)/verilator test-l1
