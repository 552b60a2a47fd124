# run alone, the fragment takes the tool commands itself
ifndef SIM_VERILATE
-include tools/tools.mk
endif

SYSTEM_BUILD ?= build/system
SYSTEM_JOBS ?= 2
SYSTEM_TOOL ?= $(SIM_VERILATE)
SYSTEM_SOURCES ?= -F dv/system/system.f
SYSTEM_TESTS ?= dv/system/tests.txt
SYSTEM_KNOWN ?= dv/system/known_issues.txt
SYSTEM_LOGS ?= $(SYSTEM_BUILD)/logs
SYSTEM_RUN_ARGS ?=
SYSTEM_EXTRA_VFLAGS ?=
SYSTEM_EXTRA_SOURCES ?=
SYSTEM_OPT ?= -O2
# coverage flags of the slice harness, kept apart so that a coverage build can be asked for here alone
SYSTEM_COVER_VFLAGS ?= --coverage-line --coverage-user --output-groups 0 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0

# the memory and reference models of the slice harness are compiled from where they stand
SYSTEM_HARNESS := $(wildcard dv/system/*.cpp) dv/harness/axi_mem.cpp dv/harness/refmodel.cpp \
  dv/harness/config.cpp dv/harness/spec.cpp
SYSTEM_HEADERS := $(wildcard dv/system/*.h) $(wildcard dv/harness/*.h)
SYSTEM_RTL := $(wildcard rtl/*.sv rtl/common/*.sv rtl/l1/*.sv rtl/*.f dv/system/*.sv dv/system/*.f)
SYSTEM_CFLAGS := -std=c++17 $(SYSTEM_OPT) -DBXW_SMALL -I$(CURDIR)/dv/system -I$(CURDIR)/dv/harness
SYSTEM_VFLAGS := --cc --exe --build --assert --x-initial unique --x-assign unique -O2 \
  -Wno-fatal -Wno-lint -Wno-style --top-module bxw_system_tb -o Vbxw_system_tb $(SYSTEM_EXTRA_VFLAGS)

SYSTEM_BIN := $(SYSTEM_BUILD)/Vbxw_system_tb

# a failed build leaves no binary, so the runner reports it
$(SYSTEM_BIN): $(SYSTEM_HARNESS) $(SYSTEM_HEADERS) $(SYSTEM_RTL) $(SYSTEM_EXTRA_SOURCES) dv/system/system.mk
	@test -n "$(SYSTEM_TOOL)" || { echo "system: no simulator command, include tools/tools.mk"; exit 1; }
	@mkdir -p $(SYSTEM_BUILD) && rm -f $@
	$(SYSTEM_TOOL) $(SYSTEM_VFLAGS) -j $(SYSTEM_JOBS) -CFLAGS "$(SYSTEM_CFLAGS)" $(SYSTEM_SOURCES) \
	  $(SYSTEM_EXTRA_SOURCES) $(addprefix $(CURDIR)/,$(SYSTEM_HARNESS)) -Mdir $(SYSTEM_BUILD)/obj \
	  > $(SYSTEM_BUILD)/build.log 2>&1 && cp $(SYSTEM_BUILD)/obj/Vbxw_system_tb $@ || \
	  { tail -30 $(SYSTEM_BUILD)/build.log; exit 1; }

.PHONY: system-binary test-system test-system-verilator

system-binary: $(SYSTEM_BIN)

SYSTEM_RUNNER = python3 dv/run_tests.py --known $(SYSTEM_KNOWN) --jobs $(SYSTEM_JOBS) --logs $(SYSTEM_LOGS) \
  --tests $(SYSTEM_TESTS) $(SYSTEM_RUN_ARGS)

test-system:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory $(SYSTEM_BIN) || true
	@$(SYSTEM_RUNNER) --build system=$(SYSTEM_BIN)

# the same harness under plain verilator with line and branch coverage; the counts of each passing
# test are left in $(SYSTEM_BUILD)/verilator/data
test-system-verilator: SYSTEM_LOGS = $(SYSTEM_BUILD)/verilator/logs
test-system-verilator:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory SYSTEM_TOOL="$(VERILATOR)" \
	  SYSTEM_BUILD=$(SYSTEM_BUILD)/verilator SYSTEM_EXTRA_VFLAGS="$(SYSTEM_COVER_VFLAGS)" system-binary || true
	@rm -rf $(SYSTEM_BUILD)/verilator/data && mkdir -p $(SYSTEM_BUILD)/verilator/data
	@BXW_COVERAGE_DIR=$(SYSTEM_BUILD)/verilator/data $(SYSTEM_RUNNER) \
	  --build system=$(SYSTEM_BUILD)/verilator/Vbxw_system_tb
