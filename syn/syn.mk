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
