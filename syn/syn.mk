# =============================================================================
# syn.mk : synthesis, timing and layout targets
# =============================================================================

FLOW_HOME ?= /opt/orfs/flow

# -----------------------------------------------------------------------------
# pnr : OpenROAD flow on each unit of the layout configuration
# -----------------------------------------------------------------------------
# Smallest first by the two-cluster cell counts. The lane runs before the
# cluster front end that places it.
PNR_UNITS ?= dsk_pe_lane dsk_part dsk_cmd dsk_window dsk_axi dsk_coord \
             dsk_wb dsk_acc dsk_sched dsk_pe_cluster dsk_rowcache
PNR_CORES ?= 2
PNR_BUILD := $(abspath $(BUILD))/pnr

.PHONY: pnr pnr-report
pnr:
	@failed=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed=$$((failed + 1)); \
	done; \
	$(PYTHON) syn/pnr_report.py $(PNR_BUILD) $(PNR_UNITS) || failed=$$((failed + 1)); \
	[ $$failed -eq 0 ]

pnr-report:
	$(PYTHON) syn/pnr_report.py $(PNR_BUILD) $(PNR_UNITS)

pnr-%:
	mkdir -p $(PNR_BUILD)/$*
	cd $(PNR_BUILD)/$* && env MAKEFLAGS= /usr/bin/time -v -o time.log \
	  $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) DSK_UNIT=$* \
	  WORK_HOME=$(PNR_BUILD)/$* NUM_CORES=$(PNR_CORES) \
	  DSK_LANE_MACRO=1 DSK_LANE_RESULTS=$(PNR_BUILD)/dsk_pe_lane/results/asap7/dsk_pe_lane/base \
	  $(if $(filter dsk_pe_lane,$*),generate_abstract,finish) > flow.log 2>&1

# -----------------------------------------------------------------------------
# synth : flow synthesis and slow-corner timing of each unit
# -----------------------------------------------------------------------------
# The flat product is about a million cells, past what this flow handles in
# one run, so each unit is synthesized alone at its product size. dsk_pe is
# synthesized as one cluster with its 16 lanes and counted N_CLUSTERS times.
SYNTH_CONFIG ?= product
SYNTH_UNITS  ?= dsk_cmd dsk_axi dsk_coord dsk_window dsk_part dsk_sched \
                dsk_rowcache dsk_pe_lane dsk_pe_cluster dsk_acc dsk_wb
SYNTH_BUILD  := $(abspath $(BUILD))/synth/$(SYNTH_CONFIG)
SYNTH_LIBS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)) \
                $(foreach m,fakeram7_256x256 fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46,$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)

.PHONY: synth synth-layout synth-report
synth:
	@failed=0; \
	for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth-$$unit || failed=$$((failed + 1)); \
	done; \
	$(PYTHON) syn/synth_report.py $(SYNTH_CONFIG) $(SYNTH_BUILD) $(SYNTH_UNITS) || failed=$$((failed + 1)); \
	[ $$failed -eq 0 ]

synth-layout:
	$(MAKE) --no-print-directory synth SYNTH_CONFIG=layout

synth-report:
	$(PYTHON) syn/synth_report.py $(SYNTH_CONFIG) $(SYNTH_BUILD) $(SYNTH_UNITS)

synth-%:
	mkdir -p $(SYNTH_BUILD)/$*
	rm -rf $(SYNTH_BUILD)/$*/results $(SYNTH_BUILD)/$*/reports $(SYNTH_BUILD)/$*/logs
	cd $(SYNTH_BUILD)/$* && env MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) DSK_UNIT=$* \
	  DSK_CONFIG=$(SYNTH_CONFIG) WORK_HOME=$(SYNTH_BUILD)/$* NUM_CORES=2 \
	  synth > synth.log 2>&1
	cd $(SYNTH_BUILD)/$* && DSK_TOP=$* DSK_SDC=$(abspath syn/dsk.sdc) \
	  DSK_NETLIST=results/asap7/$*/base/1_2_yosys.v DSK_REPORT_DIR=. \
	  DSK_LIBS="$(SYNTH_LIBS)" sta -no_splash -exit $(abspath syn/sta.tcl) > sta.log 2>&1

# -----------------------------------------------------------------------------
# sta-top : slow-corner timing of dsk_top assembled from unit netlists
# -----------------------------------------------------------------------------
# Reads the netlists that make synth-UNIT SYNTH_CONFIG=layout leaves in the
# build folder, and runs that synthesis first where a netlist is missing.
# STA_TOP_SYNTH=DIR reads another synthesis folder and runs none. The shell
# is dsk_top with dsk_pe as glue, mapped around the unit black boxes.
STA_TOP_UNITS := dsk_cmd dsk_axi dsk_coord dsk_window dsk_part dsk_sched \
                 dsk_rowcache dsk_pe_cluster dsk_acc dsk_wb
STA_TOP_SYNTH ?= $(abspath $(BUILD))/synth/layout
STA_TOP_BUILD := $(abspath $(BUILD))/sta_top
sta_top_netlist = $(STA_TOP_SYNTH)/$(1)/results/asap7/$(1)/base/1_2_yosys.v

# Submodules of a hierarchical unit netlist are renamed UNIT__NAME, so two
# units cannot define one name. The top keeps its name.
STA_TOP_RENAME = 'BEGIN { $$top = shift } \
  my %sub = map { $$_ => 1 } grep { $$_ ne $$top } /^module\s+(\S+)\s*\(/mg; \
  s/^(module\s+|\s+)(\S+)(?=\s)/my ($$lead, $$name) = ($$1, $$2); \
    $$sub{$$name} ? $$lead . ($$name =~ s{^(\\?)}{$$1$${top}__}r) : "$$lead$$name"/mge'

# Header and port declarations of the unit's top module, which give the
# shell its black boxes
STA_TOP_PORTS = 'BEGIN { $$top = shift } \
  $$in = $$head = 1 if /^module\s+\Q$$top\E\s*\(/; \
  next unless $$in; \
  print if $$head || /^\s*(input|output|inout)\b/; \
  $$head = 0 if /\);/; \
  if (/^endmodule/) { print; exit }'

# The printed log leaves out the Liberty reader's warnings.
.PHONY: sta-top
sta-top:
	@failed=0; \
	for unit in $(STA_TOP_UNITS); do \
	  $(MAKE) --no-print-directory sta-top-unit-$$unit || failed=$$((failed + 1)); \
	done; \
	[ $$failed -eq 0 ]
	@for unit in dsk_top $(STA_TOP_UNITS); do \
	  params="$$(env MAKEFLAGS= $(MAKE) --no-print-directory -s -f syn/pnr/config.mk DSK_UNIT=$$unit \
	    DSK_CONFIG=layout --eval='sta-params: ; @echo $$(VERILOG_TOP_PARAMS)' sta-params)" || exit 1; \
	  echo "$$unit $$params"; \
	done > $(STA_TOP_BUILD)/params.txt
	@echo "sta-top: shell of dsk_top in $(STA_TOP_BUILD)/dsk_top_shell.v"
	@cd $(STA_TOP_BUILD) && DSK_FILES="$(abspath $(RTL_FILES))" DSK_PARAMS=params.txt \
	  DSK_PORTS="$(STA_TOP_UNITS:%=%_ports.v)" DSK_LIBS="$(SYNTH_LIBS)" DSK_SDC=$(abspath syn/dsk.sdc) \
	  DSK_SHELL=dsk_top_shell.v yosys -q -l shell.log -c $(abspath syn/top_shell.tcl)
	@cd $(STA_TOP_BUILD) && rm -f timing_* && \
	DSK_SHELL=dsk_top_shell.v DSK_NETLISTS="$(STA_TOP_UNITS:%=%.v)" DSK_UNITS="$(STA_TOP_UNITS)" \
	  DSK_LIBS="$(SYNTH_LIBS)" DSK_SDC=$(abspath syn/dsk.sdc) DSK_REPORT_DIR=. \
	  /usr/bin/time -v -o time.log sta -no_splash -exit $(abspath syn/sta_top.tcl) > sta.log 2>&1; \
	status=$$?; \
	grep -v '^Warning [0-9]*: .*\.lib\(\.gz\)\? line' sta.log; \
	echo "sta-top: $$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' time.log) wall clock," \
	  "$$(sed -n 's/.*Maximum resident set size (kbytes): //p' time.log) KB peak memory"; \
	[ $$status -eq 0 ] || { echo "FAIL sta-top: sta exited with $$status"; exit 1; }
	@cd $(STA_TOP_BUILD) && for check in setup hold; do \
	  echo "worst unit crossings, $$check:"; head -n 11 timing_$${check}_crossings.tsv; \
	done
	@awk 'NF == 2 && $$2 ~ /^-?[0-9]+(\.[0-9]+)?$$/ { value[$$1] = $$2; next } \
	  { unread = 1 } \
	  END { \
	    split("setup hold", checks, " "); \
	    for (i = 1; i <= 2; i++) { \
	      c = checks[i]; \
	      if (!((c "_wns_ps") in value) || !((c "_tns_ps") in value) || !((c "_failing_endpoints") in value)) unread = 1; \
	      else if (value[c "_wns_ps"] < 0 || value[c "_failing_endpoints"] > 0) { print "FAIL sta-top: negative " c " slack"; failed = 1 } \
	    } \
	    if (unread) { print "FAIL sta-top: summary not readable"; exit 1 } \
	    if (failed) exit 1; \
	    print "sta-top PASS" \
	  }' $(STA_TOP_BUILD)/timing_summary.txt

sta-top-unit-%:
	@if [ ! -f $(call sta_top_netlist,$*) ] && [ "$(STA_TOP_SYNTH)" = "$(abspath $(BUILD))/synth/layout" ]; then \
	  echo "sta-top: no netlist, running make synth-$* SYNTH_CONFIG=layout"; \
	  $(MAKE) --no-print-directory synth-$* SYNTH_CONFIG=layout > /dev/null || \
	    { echo "FAIL $*: make synth-$* SYNTH_CONFIG=layout failed"; exit 1; }; \
	fi
	@[ -f $(call sta_top_netlist,$*) ] || { echo "FAIL $*: no netlist $(call sta_top_netlist,$*)"; exit 1; }
	@mkdir -p $(STA_TOP_BUILD)
	@perl -0777 -pe $(STA_TOP_RENAME) $* $(call sta_top_netlist,$*) > $(STA_TOP_BUILD)/$*.v
	@perl -ne $(STA_TOP_PORTS) $* $(call sta_top_netlist,$*) > $(STA_TOP_BUILD)/$*_ports.v
	@grep -q '^endmodule' $(STA_TOP_BUILD)/$*_ports.v || { echo "FAIL $*: no module $* in the netlist"; exit 1; }

# -----------------------------------------------------------------------------
# gls-reset : reset exit of each layout-configuration netlist in Icarus
# -----------------------------------------------------------------------------
# Reads the netlists that make synth-UNIT SYNTH_CONFIG=layout leaves in the
# build folder, and runs that synthesis first where a netlist is missing. dsk_pe_lane has no reset and no control output, and its logic
# is checked as part of the dsk_pe_cluster netlist.
GLS_UNITS ?= dsk_cmd dsk_part dsk_window dsk_axi dsk_coord dsk_wb dsk_acc \
             dsk_pe_cluster dsk_sched dsk_rowcache
GLS_SYNTH := $(abspath $(BUILD))/synth/layout
GLS_BUILD := $(abspath $(BUILD))/gls
IVERILOG  ?= iverilog
VVP       ?= vvp

# Reset as in the top-level testbench, then past the 4,200-cycle bound on
# STATUS.INIT, so the table sweeps after reset are checked too.
GLS_RESET_CYCLES ?= 16
GLS_CHECK_CYCLES ?= 4500

# GLS_FROM=pnr checks the routed netlist of make pnr-UNIT instead.
GLS_FROM ?= synth
ifeq ($(GLS_FROM),pnr)
gls_netlist = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base/6_final.v
else
gls_netlist = $(GLS_SYNTH)/$(1)/results/asap7/$(1)/base/1_2_yosys.v
endif

# Units run JOBS at a time, one Icarus process each. Each unit's output is
# kept in its own file and printed in list order at the end.
.PHONY: gls-reset
gls-reset:
	@mkdir -p $(GLS_BUILD); \
	for unit in $(GLS_UNITS); do rm -f $(GLS_BUILD)/$$unit.out $(GLS_BUILD)/$$unit.rc; done; \
	printf '%s\n' $(GLS_UNITS) | xargs -P $(JOBS) -I UNIT sh -c \
	  '$(MAKE) --no-print-directory gls-reset-UNIT > $(GLS_BUILD)/UNIT.out 2>&1; echo $$? > $(GLS_BUILD)/UNIT.rc'; \
	failed=""; \
	for unit in $(GLS_UNITS); do \
	  cat $(GLS_BUILD)/$$unit.out; \
	  [ "$$(cat $(GLS_BUILD)/$$unit.rc 2> /dev/null)" = 0 ] || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "gls-reset FAIL:$$failed"; exit 1; fi; \
	echo "gls-reset PASS: $(GLS_UNITS)"

gls-reset-%:
	@command -v $(IVERILOG) > /dev/null && command -v $(VVP) > /dev/null || \
	  { echo "FAIL $*: $(IVERILOG) or $(VVP) not found"; exit 1; }
	@if [ ! -f $(call gls_netlist,$*) ] && [ "$(GLS_FROM)" = synth ]; then \
	  echo "gls-reset-$*: no netlist, running make synth-$* SYNTH_CONFIG=layout"; \
	  $(MAKE) --no-print-directory synth-$* SYNTH_CONFIG=layout > /dev/null || \
	    { echo "FAIL $*: make synth-$* SYNTH_CONFIG=layout failed"; exit 1; }; \
	fi
	@[ -f $(call gls_netlist,$*) ] || \
	  { echo "FAIL $*: no netlist $(call gls_netlist,$*)"; exit 1; }
	@mkdir -p $(GLS_BUILD)/$*
	@$(PYTHON) syn/gls/gls_reset_tb.py --reset-cycles $(GLS_RESET_CYCLES) \
	  --check-cycles $(GLS_CHECK_CYCLES) $* $(call gls_netlist,$*) $(GLS_BUILD)/$*/tb_gls_reset.sv
	@FLOW_HOME=$(FLOW_HOME) $(IVERILOG) -g2012 -s tb_gls_reset -o $(GLS_BUILD)/$*/reset.vvp \
	  -c syn/gls/cells.f -c syn/gls/macros.f $(GLS_BUILD)/$*/tb_gls_reset.sv \
	  $(call gls_netlist,$*) > $(GLS_BUILD)/$*/compile.log 2>&1 || \
	  { tail -n 5 $(GLS_BUILD)/$*/compile.log; echo "FAIL $*: Icarus compile"; exit 1; }
	@start=$$(date +%s); \
	$(VVP) -n $(GLS_BUILD)/$*/reset.vvp > $(GLS_BUILD)/$*/reset.log 2>&1; status=$$?; \
	echo "GLS TIME $* $$(( $$(date +%s) - start )) s simulation"; \
	grep -E '^GLS (UNIT|START|PASS|FAIL)' $(GLS_BUILD)/$*/reset.log; \
	grep -E '^GLS CONTROL' $(GLS_BUILD)/$*/reset.log | grep -v 'x_cycles    0 ' || true; \
	[ $$status -eq 0 ] && grep -qx 'GLS PASS' $(GLS_BUILD)/$*/reset.log

# -----------------------------------------------------------------------------
# gls-top : one two-cluster case with one unit's netlist in place of its RTL
# -----------------------------------------------------------------------------
# GLS_UNIT names the unit. syn/gls/gls_wrap.py renames the netlist modules
# (top to UNIT_netlist) and writes a shell named after the RTL module, with
# its header, around the netlist. The rest of the top level is RTL, built as
# the two-cluster testbench is. dsk_pe has no netlist of its own, so its two
# dsk_pe_cluster instances (16 lanes each) take the cluster netlist and its
# counter sums stay RTL.
GLS_UNIT     ?= dsk_cmd
GLS_MODULE   := $(if $(filter dsk_pe,$(GLS_UNIT)),dsk_pe_cluster,$(GLS_UNIT))
GLS_TOP_CASE ?= fp32_order2_c0_k1_cin
GLS_TOP_SRC  := $(shell grep -l '^module $(GLS_MODULE)\b' $(RTL_FILES) 2> /dev/null)

# GLS_SHADOW=1 also runs the RTL of the unit, renamed UNIT_rtl, on the same
# inputs and prints each output that differs from the netlist's after reset.
GLS_SHADOW ?= 0
ifeq ($(GLS_SHADOW),1)
GLS_TOP      := $(GLS_BUILD)/top_$(GLS_UNIT)_shadow
GLS_TOP_RTL  := $(filter-out $(GLS_TOP_SRC),$(RTL_FILES)) $(GLS_TOP)/$(GLS_MODULE)_rtl.sv
GLS_WRAP_OPT := --shadow
else
GLS_TOP      := $(GLS_BUILD)/top_$(GLS_UNIT)
GLS_TOP_RTL  := $(filter-out $(GLS_TOP_SRC),$(RTL_FILES))
GLS_WRAP_OPT :=
endif
GLS_SHELL    := $(GLS_TOP)/$(GLS_MODULE).sv

# Extra plusargs of the case run. A shadow run writes its trace into the
# case folder for gls-replay.
GLS_RUN_ARGS  ?=
GLS_TRACE     ?= $(GLS_TOP)/cases/$(GLS_TOP_CASE)/trace.txt
GLS_TRACE_ARG := $(if $(filter 1,$(GLS_SHADOW)),+gls_trace=$(GLS_TRACE))

# The white-box reader of the cluster's queue is left out with its netlist.
GLS_DEFINES  := +define+GLS_NETLIST_$(GLS_MODULE)

# The cases are short, so the C++ is compiled without optimization, as for
# the unit testbenches. GLS_TOP_OPT="-CFLAGS -O1" builds as the RTL top does.
GLS_TOP_OPT ?=

# The flop cells come from syn/gls/cells_seq.sv (see there), the gates
# from the platform models.

# Build figures per step: wall time and the largest process (GNU time).
gls_time = /usr/bin/time -f '$(1) %e s %M KB' -a -o $(GLS_TOP)/build.time

.PHONY: gls-top gls-top-build gls-top-cases
gls-top-build: $(GLS_TOP)/obj/Vtb_top

$(GLS_SHELL): $(wildcard $(call gls_netlist,$(GLS_MODULE))) $(GLS_TOP_SRC) syn/gls/gls_wrap.py \
              syn/pnr/config.mk
	@[ -n "$(GLS_TOP_SRC)" ] || { echo "FAIL $(GLS_UNIT): no RTL module $(GLS_MODULE)"; exit 1; }
	@[ -f $(call gls_netlist,$(GLS_MODULE)) ] || [ "$(GLS_FROM)" != synth ] || \
	  { echo "gls-top: no netlist, running make synth-$(GLS_MODULE) SYNTH_CONFIG=layout"; \
	    $(MAKE) --no-print-directory synth-$(GLS_MODULE) SYNTH_CONFIG=layout > /dev/null; }
	@[ -f $(call gls_netlist,$(GLS_MODULE)) ] || \
	  { echo "FAIL $(GLS_UNIT): no netlist $(call gls_netlist,$(GLS_MODULE))"; exit 1; }
	mkdir -p $(GLS_TOP)
	params="$$(env MAKEFLAGS= $(MAKE) --no-print-directory -s -f syn/pnr/config.mk DSK_UNIT=$(GLS_MODULE) \
	  DSK_CONFIG=layout --eval='gls-params: ; @echo $$(VERILOG_TOP_PARAMS)' gls-params)" && \
	$(PYTHON) syn/gls/gls_wrap.py $(GLS_WRAP_OPT) $(GLS_MODULE) $(GLS_TOP_SRC) \
	  $(call gls_netlist,$(GLS_MODULE)) $(GLS_TOP)/$(GLS_MODULE)_netlist.v $@.tmp $$params
	mv $@.tmp $@

$(GLS_TOP)/$(GLS_MODULE)_rtl.sv: $(GLS_TOP_SRC)
	mkdir -p $(GLS_TOP)
	sed 's/^module $(GLS_MODULE)\b/module $(GLS_MODULE)_rtl/' $< > $@
	grep -q '^module $(GLS_MODULE)_rtl\b' $@

$(GLS_TOP)/obj/Vtb_top: $(GLS_SHELL) $(GLS_TOP_RTL) syn/gls/cells_vlt.f syn/gls/cells_seq.sv syn/gls/cells.vlt \
                        $(TB_FILES) $(TB_DIR)/hier.vlt
	rm -rf $(GLS_TOP)/obj $(GLS_TOP)/build.time
	mkdir -p $(GLS_TOP)/obj
	FLOW_HOME=$(FLOW_HOME) $(call gls_time,verilate) $(VERILATOR) $(VSIM_HIER) $(GLS_TOP_OPT) \
	  $(TB_SMALL) $(GLS_DEFINES) --timescale 1ns/1ps syn/gls/cells.vlt $(GLS_TOP_RTL) \
	  -f syn/gls/cells_vlt.f $(GLS_SHELL) $(GLS_TOP)/$(GLS_MODULE)_netlist.v $(TB_FILES) \
	  --top-module tb_top -Mdir $(GLS_TOP)/obj 2>&1 | tee $(GLS_TOP)/verilate.log; \
	  [ $${PIPESTATUS[0]} -eq 0 ]
	# A width warning on the shell is a port that the netlist flattened
	# differently from the RTL type, so it fails the build.
	! grep -F '$(GLS_SHELL)' $(GLS_TOP)/verilate.log | grep -q '%Warning-WIDTH'
	$(call gls_time,compile) $(call vsim_hier_make,$(GLS_TOP)/obj,Vtb_top)
	@echo "GLS BUILD $(GLS_UNIT) $$(tr '\n' ' ' < $(GLS_TOP)/build.time)"

gls-top: gls-top-build
	rm -rf $(GLS_TOP)/cases/$(GLS_TOP_CASE)
	mkdir -p $(GLS_TOP)/cases
	$(PYTHON) $(TOP_GEN) $(TOP_SMALL_GEN) --out $(GLS_TOP)/cases --case $(GLS_TOP_CASE)
	start=$$(date +%s); \
	$(GLS_TOP)/obj/Vtb_top +case=$(GLS_TOP)/cases/$(GLS_TOP_CASE) $(VSIM_RUN) $(GLS_TRACE_ARG) $(GLS_RUN_ARGS) \
	  > $(GLS_TOP)/cases/$(GLS_TOP_CASE)/sim.log; status=$$?; \
	echo "GLS RUN $(GLS_UNIT) $(GLS_TOP_CASE) $$(( $$(date +%s) - start )) s"; \
	[ $$status -eq 0 ] || { tail -n 5 $(GLS_TOP)/cases/$(GLS_TOP_CASE)/sim.log; exit 1; }
	$(PYTHON) $(TOP_CHECK) $(GLS_TOP)/cases/$(GLS_TOP_CASE)

# Hand-written cases of tests/cases on the same build, with the pass rule
# of the RTL runs
gls-top-cases: gls-top-build
	@failed=""; \
	for name in $(TB_CASES); do \
	  $(MAKE) --no-print-directory gls-top-case-$$name > /dev/null 2>&1 && echo "PASS $$name" || \
	    { echo "FAIL $$name"; failed="$$failed $$name"; }; \
	done; \
	[ -z "$$failed" ]

gls-top-case-%: gls-top-build
	$(call tb_run_case,$(patsubst $(abspath $(BUILD))/%,%,$(GLS_TOP))/obj,gls_$(GLS_UNIT)_$*,$*)

# -----------------------------------------------------------------------------
# gls-replay : the netlist in Icarus on the trace of a shadow run
# -----------------------------------------------------------------------------
# Reads GLS_TRACE as make gls-top GLS_SHADOW=1 wrote it and fails when a
# known output bit of the netlist in Icarus differs from the RTL copy.
# Differences from the netlist under Verilator are printed only.
GLS_REPLAY := $(GLS_BUILD)/replay_$(GLS_UNIT)

.PHONY: gls-replay
gls-replay:
	@[ -f $(GLS_TRACE) ] || { echo "FAIL $(GLS_UNIT): no trace $(GLS_TRACE)"; exit 1; }
	@command -v $(IVERILOG) > /dev/null && command -v $(VVP) > /dev/null || \
	  { echo "FAIL $(GLS_UNIT): $(IVERILOG) or $(VVP) not found"; exit 1; }
	mkdir -p $(GLS_REPLAY)
	$(PYTHON) syn/gls/gls_replay.py $(GLS_MODULE) $(GLS_TOP_SRC) $(call gls_netlist,$(GLS_MODULE)) \
	  $(GLS_TRACE) $(GLS_REPLAY)/tb_gls_replay.sv
	FLOW_HOME=$(FLOW_HOME) $(IVERILOG) -g2012 -s tb_gls_replay -o $(GLS_REPLAY)/replay.vvp \
	  -c syn/gls/cells.f -c syn/gls/macros.f $(GLS_REPLAY)/tb_gls_replay.sv \
	  $(call gls_netlist,$(GLS_MODULE)) > $(GLS_REPLAY)/compile.log 2>&1 || \
	  { tail -n 5 $(GLS_REPLAY)/compile.log; echo "FAIL $(GLS_UNIT): Icarus compile"; exit 1; }
	$(VVP) -n $(GLS_REPLAY)/replay.vvp > $(GLS_REPLAY)/replay.log 2>&1
	@grep -m 20 '^REPLAY RTL' $(GLS_REPLAY)/replay.log || true
	@grep -m 5 '^REPLAY VERILATOR' $(GLS_REPLAY)/replay.log || true
	@grep '^REPLAY END' $(GLS_REPLAY)/replay.log
	@grep -q '^REPLAY END .*, 0 differ from the RTL' $(GLS_REPLAY)/replay.log
