# =============================================================================
# Makefile : lint, test, elab, coverage, formal, mutants, synth and layout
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
CCACHE_HOME := $(abspath $(BUILD))/ccache
ifneq ($(CCACHE),)
  export CCACHE_DIR ?= $(CCACHE_HOME)
  VSIM_FLAGS += -MAKEFLAGS OBJCACHE=$(CCACHE)
endif

# Coverage builds (COVERAGE=1) sit in their own folder, so a plain build is
# never taken for an instrumented one or the other way round. Each run
# writes its points to a file named after its make target. The functions
# that register the points are split, because gcc at -O1 takes over ten
# minutes on the single function of a top-level build.
COVERAGE  ?= 0
COV_DIR   := $(abspath $(BUILD))/coverage
COV_DATA  := $(COV_DIR)/data
COV_VLT   := dv/coverage/exclude.vlt
COV_FLAGS := --coverage-line --coverage-user --output-split-cfuncs 2000 $(COV_VLT)
ifeq ($(COVERAGE),1)
  override BUILD := $(BUILD)/coverage
  VSIM_FLAGS     += $(COV_FLAGS)
  VSIM_HIER      += $(COV_FLAGS)
  VSIM_RUN_BASE  := $(VSIM_RUN)
  VSIM_RUN        = $(VSIM_RUN_BASE) +verilator+coverage+file+$(COV_DATA)/$@.dat
endif

UNIT_TESTS :=
TOP_TESTS  :=

# Tests that fail on a listed known issue: run and reported, never counted
# as passes, and they do not fail the run.
KNOWN_ISSUE_TESTS :=

# Targets that start first in their pool of make test, longest first as
# measured by make coverage on two cores. The rest follow in list order, and
# the known-issue tests come last, so test-part-uc3 finds the objects of
# test-part, which builds the same testbench, in the compiler cache.
SLOW_TESTS := tb-build tb-build-small test-sched test-part test-pe-cluster \
              test-sched-2cl test-window test-pe-lane test-rowcache test-acc \
              test-wb test-part-2cl

.PHONY: all lint test elab coverage formal mutants synth pnr clean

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
	@BUILD="$(BUILD)" JOBS="$(JOBS)" KNOWN_ISSUE_TESTS="$(KNOWN_ISSUE_TESTS)" SLOW_TESTS="$(SLOW_TESTS)" \
	  scripts/run_tests.sh $(UNIT_TESTS) $(TOP_TESTS)

# -----------------------------------------------------------------------------
# coverage : make test on coverage builds, then lines, branches, cover points
# -----------------------------------------------------------------------------
# The suite runs once, instrumented, and its pass or fail counts as make
# test. The report sums Verilator's own counts against the targets.
COV_MIN_LINE   ?= 90
COV_MIN_BRANCH ?= 90

# Cover points that no run of make coverage reaches, reported and not
# failed
COV_KNOWN_MISSES :=

# Targets that leave no coverage data: the model self-test runs no
# simulation, and the xfail cases end in $fatal, after which Verilator
# writes no coverage file
COV_NO_DATA = model-selftest $(foreach test,$(TOP_TESTS),$(if $(findstring xfail_,$(test)),$(test)))

.PHONY: coverage coverage-report
coverage:
	rm -rf $(COV_DATA)
	mkdir -p $(COV_DATA)
	@BUILD="$(BUILD)" JOBS="$(JOBS)" COVERAGE=1 KNOWN_ISSUE_TESTS="$(KNOWN_ISSUE_TESTS)" \
	  SLOW_TESTS="$(SLOW_TESTS)" scripts/run_tests.sh $(UNIT_TESTS) $(TOP_TESTS); \
	  tests=$$?; \
	  $(MAKE) --no-print-directory coverage-report; report=$$?; \
	  [ $$tests -eq 0 ] && [ $$report -eq 0 ]

coverage-report:
	$(PYTHON) dv/coverage/report.py --data $(COV_DATA) --out $(COV_DIR) \
	  --rtl $(RTL_F) --points dv/coverage/points.txt \
	  --exclude $(COV_VLT) --line $(COV_MIN_LINE) --branch $(COV_MIN_BRANCH) \
	  --tests "$(filter-out $(COV_NO_DATA),$(UNIT_TESTS) $(TOP_TESTS))" \
	  --optional "$(KNOWN_ISSUE_TESTS)" \
	  --known-misses "$(COV_KNOWN_MISSES)"

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# mutants : one-line faults of the units whose own tests pass
# -----------------------------------------------------------------------------
MUTANT_UNITS ?= cmd,axi,coord,window,part,sched,rowcache,pe,acc,wb

mutants:
	$(PYTHON) scripts/mutants.py run --units "$(MUTANT_UNITS)" --build "$(BUILD)"
