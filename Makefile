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

# Simulation builds: assertions on, X values randomized at start.
VSIM_FLAGS := --binary --timing --assert -j $(JOBS) -Wall -Wno-fatal \
              -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
              --x-assign unique --x-initial unique -O2 -CFLAGS -O1
VSIM_RUN   := +verilator+rand+reset+2

UNIT_TESTS :=
TOP_TESTS  :=

# Tests that fail on a listed known issue: run and reported, never counted
# as passes, and they do not fail the run.
KNOWN_ISSUE_TESTS :=

.PHONY: all lint test elab formal mutants synth pnr model clean

all: lint test elab

-include dv/unit/*/unit.mk
-include dv/tb/top.mk
-include dv/model/model.mk
-include formal/formal.mk

# -----------------------------------------------------------------------------
# lint : Verilator -Wall and slang on each shipped build
# -----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module dsk_top
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module dsk_top \
	  -GN_CLUSTERS=2 -GWINDOW_NNZ=512
	slang -f $(RTL_F) --top dsk_top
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
	@KNOWN_ISSUE_TESTS="$(KNOWN_ISSUE_TESTS)" scripts/run_tests.sh $(UNIT_TESTS) $(TOP_TESTS)

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# mutants : one-line faults of the units whose own tests pass
# -----------------------------------------------------------------------------
MUTANT_UNITS ?= cmd,axi,coord,window,part,sched,rowcache,pe,acc,wb

mutants:
	$(PYTHON) scripts/mutants.py run --units "$(MUTANT_UNITS)"
