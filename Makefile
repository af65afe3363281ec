# =============================================================================
# Makefile : lint, test, elab, formal, mutants, synth and layout
# =============================================================================

SHELL     := /bin/bash
BUILD     ?= build
VERILATOR ?= verilator
PYTHON    ?= python3
JOBS      ?= $(shell nproc)

RTL_F     := rtl/dsk_top.f
RTL_FILES := $(shell cat $(RTL_F))

# Simulation builds: assertions on, X values randomized at start. Unit
# testbenches simulate for seconds but take minutes to compile, so their C++
# is built without optimization. The top-level builds add -O1 after it.
VSIM_FLAGS := --binary --timing --assert -j $(JOBS) -Wall -Wno-fatal \
              -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
              --x-assign unique --x-initial unique -O2 -CFLAGS -O0
VSIM_TOP_OPT := -CFLAGS -O1
VSIM_RUN   := +verilator+rand+reset+2

# Builds that hold the clusters compile the lane once as a hierarchical
# block. They are verilated without --build and then compiled by the
# generated makefile, because --build with parallel jobs runs two makes of
# the block library at once, which race on its precompiled header.
VSIM_HIER  := $(filter-out --binary,$(VSIM_FLAGS)) --main --exe --hierarchical dv/tb/hier.vlt
vsim_hier_make = $(MAKE) -C $(1) -f $(2)_hier.mk hier_build -j $(JOBS) \
                 $(if $(CCACHE),OBJCACHE=$(CCACHE))

# Every build compiles the same Verilator runtime, so the objects are taken
# from a compiler cache when there is one. The cache sits in the build
# folder, because CI may run without a home folder.
CCACHE ?= $(shell command -v ccache)
ifneq ($(CCACHE),)
  export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
  VSIM_FLAGS += -MAKEFLAGS OBJCACHE=$(CCACHE)
endif

UNIT_TESTS :=
TOP_TESTS  :=

# Tests that fail on a listed known issue: run and reported, never counted
# as passes, and they do not fail the run.
KNOWN_ISSUE_TESTS :=

# Targets that start first in their pool of make test, longest first as
# measured by make test on two cores. The rest follow in list order, and
# the known-issue tests come last, so test-part-uc3 finds the objects of
# test-part, which builds the same testbench, in the compiler cache.
SLOW_TESTS := tb-build tb-build-small test-sched test-window test-pe-cluster \
              test-part-2cl test-pe-lane test-rowcache test-sched-2cl \
              tb-case-xfail_watchdog

.PHONY: all lint test elab formal mutants synth pnr model clean

all: lint test elab

-include dv/unit/*/unit.mk
-include dv/tb/top.mk
-include dv/model/model.mk
-include formal/formal.mk
-include syn/*.mk

# -----------------------------------------------------------------------------
# lint : Verilator -Wall and slang on each shipped build
# -----------------------------------------------------------------------------
# The four runs are independent, so make -j runs them side by side.
.PHONY: lint-verilator lint-verilator-small lint-slang lint-slang-small
lint: lint-verilator lint-verilator-small lint-slang lint-slang-small

lint-verilator:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module dsk_top

lint-verilator-small:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module dsk_top \
	  -GN_CLUSTERS=2 -GWINDOW_NNZ=512

lint-slang:
	slang -f $(RTL_F) --top dsk_top

lint-slang-small:
	slang -f $(RTL_F) --top dsk_top -G N_CLUSTERS=2 -G WINDOW_NNZ=512

# -----------------------------------------------------------------------------
# elab : Yosys reads the whole design and checks its structure
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys
	# Yosys's slang front end skips the analysis passes, so undriven
	# variables are caught by slang itself.
	slang -q -D SYNTHESIS -f $(RTL_F) --top dsk_top \
	  -Wunassigned-variable -Werror=unassigned-variable

# -----------------------------------------------------------------------------
# test : unit and top-level tests, summary line at the end
# -----------------------------------------------------------------------------
test:
	@BUILD="$(BUILD)" KNOWN_ISSUE_TESTS="$(KNOWN_ISSUE_TESTS)" SLOW_TESTS="$(SLOW_TESTS)" \
	  scripts/run_tests.sh $(UNIT_TESTS) $(TOP_TESTS)

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# mutants : one-line faults of the units whose own tests pass
# -----------------------------------------------------------------------------
MUTANT_UNITS ?= cmd,axi,coord,window,part,sched,rowcache,pe,acc,wb

mutants:
	$(PYTHON) scripts/mutants.py run --units "$(MUTANT_UNITS)" --build "$(BUILD)"
