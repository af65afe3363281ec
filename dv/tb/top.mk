# =============================================================================
# top.mk : top-level testbench builds, self-test and case runs
# =============================================================================

TB_DIR        := dv/tb
TB_FILES      := $(TB_DIR)/tb_pkg.sv $(TB_DIR)/tb_need_pkg.sv $(TB_DIR)/tb_axi_mem.sv \
                 $(TB_DIR)/tb_axi_check.sv $(TB_DIR)/tb_axil_master.sv $(TB_DIR)/tb_axil_check.sv \
                 $(TB_DIR)/tb_cover.sv $(TB_DIR)/tb_axi_sva.sv $(TB_DIR)/tb_sched_check.sv \
                 $(TB_DIR)/tb_coord_check.sv $(TB_DIR)/tb_hol_check.sv $(TB_DIR)/tb_part_record.sv \
                 $(TB_DIR)/tb_idle_record.sv $(TB_DIR)/tb_need_record.sv \
                 $(TB_DIR)/tb_deadline_check.sv $(TB_DIR)/tb_mem_rules.sv $(TB_DIR)/tb_top.sv
TB_SELF_FILES := $(TB_DIR)/tb_pkg.sv $(TB_DIR)/tb_axi_mem.sv $(TB_DIR)/tb_axi_check.sv \
                 $(TB_DIR)/tb_mem_selftest.sv
TB_SMALL      := -GN_CLUSTERS=2 -GWINDOW_NNZ=512
TB_CASE_DIR   := tests/cases
TB_CASES      := $(notdir $(wildcard $(TB_CASE_DIR)/*))
TOP_GEN       := dv/model/gen_cases.py
TOP_CHECK     := dv/model/check.py
TOP_SMALL_GEN := --small
UC3_RECORD    := part_record.txt
UC3_REPORT    := dv/model/uc3_report.py

.PHONY: tb-build tb-build-small tb-selftest top-model-missing top-list-failed \
        top-small-list-failed

# -----------------------------------------------------------------------------
# Builds: product configuration and the two-cluster, 512-nonzero one
# -----------------------------------------------------------------------------
tb-build: $(BUILD)/tb/Vtb_top

tb-build-small: $(BUILD)/tb_small/Vtb_top

$(BUILD)/tb/Vtb_top: $(RTL_FILES) $(TB_FILES) $(RTL_F) $(TB_DIR)/hier.vlt
	mkdir -p $(BUILD)/tb
	$(VERILATOR) $(VSIM_HIER) $(VSIM_TOP_OPT) -f $(RTL_F) $(TB_FILES) \
	  --top-module tb_top -Mdir $(BUILD)/tb
	$(call vsim_hier_make,$(BUILD)/tb,Vtb_top)

$(BUILD)/tb_small/Vtb_top: $(RTL_FILES) $(TB_FILES) $(RTL_F) $(TB_DIR)/hier.vlt
	mkdir -p $(BUILD)/tb_small
	$(VERILATOR) $(VSIM_HIER) $(VSIM_TOP_OPT) $(TB_SMALL) -f $(RTL_F) $(TB_FILES) \
	  --top-module tb_top -Mdir $(BUILD)/tb_small
	$(call vsim_hier_make,$(BUILD)/tb_small,Vtb_top)

# -----------------------------------------------------------------------------
# Memory model self-test
# -----------------------------------------------------------------------------
UNIT_TESTS += tb-selftest

tb-selftest: $(BUILD)/tb/selftest/Vtb_mem_selftest
	$(BUILD)/tb/selftest/Vtb_mem_selftest +dir=$(BUILD)/tb/selftest $(VSIM_RUN)

$(BUILD)/tb/selftest/Vtb_mem_selftest: $(TB_SELF_FILES)
	mkdir -p $(BUILD)/tb/selftest
	$(VERILATOR) $(VSIM_FLAGS) $(TB_SELF_FILES) --top-module tb_mem_selftest \
	  -Mdir $(BUILD)/tb/selftest

# -----------------------------------------------------------------------------
# Generated cases: model, simulation, checker
# -----------------------------------------------------------------------------
# A missing generator or a failing case list is a failed test, never an
# empty list. The lists take a few seconds of Python, so only the goals
# that run the whole suite build them.
TOP_LIST_GOALS := all test coverage coverage-report

# Generated cases outside the CI subset that reach cover points of the
# test plan, section 8
TOP_COVER_CASES := bf16_order3_c0_k15_sweep fp16_order3_c0_k15_sweep fp16_order3_c0_k16_sweep \
                   fp16_order3_c0_k17_sweep e4m3_order3_c0_k15_sweep e4m3_order3_c0_k17_sweep \
                   e5m2_order3_c0_k15_sweep e5m2_order3_c0_k16_sweep int8_order3_c0_k15_sweep \
                   decerr_rd_row ring_wrap_66 fp16_order3_c0_k16_maxidx reset_phase_partition \
                   reset_phase_merge abort_status_write_failed abort_phase_partition
# Drawn cases of the random sweep (test plan, section 5.11) and reduced
# draws that once failed, on the two-cluster build
TOP_RANDOM_CI := rand_bf16_o4_k136_3jobs_regs_abort_ivory_cedar \
                 rand_bf16_o6_k249_3jobs_regs_reset_hardy_badger \
                 rand_e5m2_o4_k96_2jobs_regs_slverr_rd_coord_amber_falcon \
                 rand_e5m2_o6_k309_slverr_rd_row_mellow_willow \
                 rand_e4m3_o2_k257_regs_decerr_wr_merge_bold_bramble \
                 rand_bf16_o4_k4_4jobs_index_err_mellow_valley \
                 rand_e5m2_o5_k127_4jobs_regs_desc_err_faint_grove \
                 rand_fp32_o2_k298_3jobs_regs_brisk_lantern \
                 rand_e4m3_o6_k129_3jobs_regs_tawny_upland \
                 rand_int8_o2_k22_4jobs_regs_young_kelp \
                 rand_min_fp32_o2_k16_decerr_wr_status_icy_orchid \
                 rand_min_fp32_o4_k256_level1_issue_bound_young_island
# Generated cases outside the two-cluster CI subset that abort and reset
# while a window waits behind the refining lanes of dsk_part
TOP_SMALL_COVER_CASES := abort_phase_held reset_phase_held
ifneq ($(if $(MAKECMDGOALS),$(filter $(TOP_LIST_GOALS),$(MAKECMDGOALS)),all),)
ifneq ($(wildcard $(TOP_GEN)),)
  TOP_CI_CASES := $(shell $(PYTHON) $(TOP_GEN) --list --ci)
  ifneq ($(.SHELLSTATUS),0)
    TOP_TESTS += top-list-failed
  else ifeq ($(strip $(TOP_CI_CASES)),)
    TOP_TESTS += top-list-failed
  else
    TOP_TESTS += $(addprefix top-,$(TOP_CI_CASES))
  endif
  TOP_SMALL_CI_CASES := $(shell $(PYTHON) $(TOP_GEN) --list --ci $(TOP_SMALL_GEN))
  ifneq ($(.SHELLSTATUS),0)
    TOP_TESTS += top-small-list-failed
  else ifeq ($(strip $(TOP_SMALL_CI_CASES)),)
    TOP_TESTS += top-small-list-failed
  else
    TOP_TESTS += $(addprefix top-small-,$(TOP_SMALL_CI_CASES))
  endif
  TOP_TESTS += $(addprefix top-,$(TOP_COVER_CASES))
  TOP_TESTS += $(addprefix top-small-,$(TOP_RANDOM_CI))
  TOP_TESTS += $(addprefix top-small-,$(TOP_SMALL_COVER_CASES))
else
  TOP_TESTS += top-model-missing
endif
endif

# Cases that fail on a listed known issue run after the suite and do not
# fail it.
TOP_KNOWN_ISSUES  :=

TOP_TESTS         := $(filter-out $(TOP_KNOWN_ISSUES),$(TOP_TESTS))
KNOWN_ISSUE_TESTS += $(TOP_KNOWN_ISSUES)

top-model-missing:
	@echo "FAIL: $(TOP_GEN) is missing, so no generated top-level case can run" >&2
	@exit 1

top-list-failed:
	@echo "FAIL: $(TOP_GEN) --list --ci failed or listed no case" >&2
	@exit 1

top-small-list-failed:
	@echo "FAIL: $(TOP_GEN) --list --ci $(TOP_SMALL_GEN) failed or listed no case" >&2
	@exit 1

top-%: tb-build
	mkdir -p $(BUILD)/top
	$(PYTHON) $(TOP_GEN) --out $(BUILD)/top --case $*
	$(BUILD)/tb/Vtb_top +case=$(BUILD)/top/$* +part_record=$(BUILD)/top/$*/$(UC3_RECORD) \
	  $(VSIM_RUN) > $(BUILD)/top/$*/sim.log || \
	  { tail -n 5 $(BUILD)/top/$*/sim.log; exit 1; }
	$(PYTHON) $(TOP_CHECK) $(BUILD)/top/$*

# Same cases on the two-cluster, 512-nonzero build, from the model in the
# same configuration
top-small-%: tb-build-small
	mkdir -p $(BUILD)/top_small
	$(PYTHON) $(TOP_GEN) $(TOP_SMALL_GEN) --out $(BUILD)/top_small --case $*
	$(BUILD)/tb_small/Vtb_top +case=$(BUILD)/top_small/$* \
	  +part_record=$(BUILD)/top_small/$*/$(UC3_RECORD) $(VSIM_RUN) \
	  > $(BUILD)/top_small/$*/sim.log || { tail -n 5 $(BUILD)/top_small/$*/sim.log; exit 1; }
	$(PYTHON) $(TOP_CHECK) $(BUILD)/top_small/$*

# -----------------------------------------------------------------------------
# Hand-written cases, both configurations
# -----------------------------------------------------------------------------
# A case passes on TB PASS and exit 0, and each FILE.expect must equal the
# FILE that its script dumped. A case named xfail_* must end in TB FAIL with
# the reason held in reason.expect, which shows that the check can fail.
TOP_TESTS += $(addprefix tb-case-,$(TB_CASES)) $(addprefix tb-small-case-,$(TB_CASES))

define tb_run_case
	rm -rf $(BUILD)/top/$(2)
	mkdir -p $(BUILD)/top
	cp -r $(TB_CASE_DIR)/$(3) $(BUILD)/top/$(2)
	dir=$(BUILD)/top/$(2); \
	$(BUILD)/$(1)/Vtb_top +case=$$dir $(VSIM_RUN) > $$dir/sim.log; status=$$?; \
	if [ -f $$dir/reason.expect ]; then \
	  [ $$status -ne 0 ] && grep -qxF "TB FAIL $$(cat $$dir/reason.expect)" $$dir/sim.log || \
	    { echo "expected TB FAIL $$(cat $$dir/reason.expect)"; tail -n 5 $$dir/sim.log; exit 1; }; \
	else \
	  [ $$status -eq 0 ] && grep -qx "TB PASS" $$dir/sim.log || \
	    { tail -n 5 $$dir/sim.log; exit 1; }; \
	  for expect in $$dir/*.expect; do \
	    [ -e "$$expect" ] || continue; \
	    cmp "$$expect" "$${expect%.expect}" || exit 1; \
	  done; \
	fi
endef

tb-case-%: tb-build
	$(call tb_run_case,tb,tb_$*,$*)

tb-small-case-%: tb-build-small
	$(call tb_run_case,tb_small,tb_small_$*,$*)

# -----------------------------------------------------------------------------
# Every generated case, outside CI
# -----------------------------------------------------------------------------
# The list is taken in the recipe, so that a failing generator or an empty
# list fails the target instead of running no case.
.PHONY: top-all top-small-all
top-all: tb-build
	@cases=$$($(PYTHON) $(TOP_GEN) --list) && [ -n "$$cases" ] || \
	  { echo "FAIL: $(TOP_GEN) --list failed or listed no case" >&2; exit 1; }; \
	BUILD="$(BUILD)" JOBS="$(JOBS)" scripts/run_tests.sh $$(printf 'top-%s ' $$cases)

# Same on the two-cluster, 512-nonzero build
top-small-all: tb-build-small
	@cases=$$($(PYTHON) $(TOP_GEN) --list $(TOP_SMALL_GEN)) && [ -n "$$cases" ] || \
	  { echo "FAIL: $(TOP_GEN) --list $(TOP_SMALL_GEN) failed or listed no case" >&2; exit 1; }; \
	BUILD="$(BUILD)" JOBS="$(JOBS)" scripts/run_tests.sh $$(printf 'top-small-%s ' $$cases)

# -----------------------------------------------------------------------------
# Random sweep: make top-random RANDOM_COUNT=N RANDOM_BUILD=small|product
# -----------------------------------------------------------------------------
# Runs the first RANDOM_COUNT drawn cases from draw RANDOM_START on, prints
# one line per failed case with its first miss, then the counts.
RANDOM_COUNT  ?= 50
RANDOM_START  ?= 0
RANDOM_BUILD  ?= small
RANDOM_PREFIX := $(if $(filter product,$(RANDOM_BUILD)),top-,top-small-)
RANDOM_TB     := $(if $(filter product,$(RANDOM_BUILD)),tb-build,tb-build-small)
RANDOM_LIST   := $(BUILD)/random_$(RANDOM_BUILD).txt

.PHONY: top-random
top-random: $(RANDOM_TB)
	@[ "$(RANDOM_BUILD)" = small ] || [ "$(RANDOM_BUILD)" = product ] || \
	  { echo "FAIL: RANDOM_BUILD must be small or product" >&2; exit 1; }
	@$(PYTHON) $(TOP_GEN) --list --random $(RANDOM_COUNT) --random-start $(RANDOM_START) \
	  > $(RANDOM_LIST) && [ -s $(RANDOM_LIST) ] || \
	  { echo "FAIL: $(TOP_GEN) --list --random failed or listed no case" >&2; exit 1; }
	@BUILD="$(BUILD)" JOBS="$(JOBS)" scripts/run_tests.sh \
	  $$(sed 's/^/$(RANDOM_PREFIX)/' $(RANDOM_LIST)) > $(BUILD)/random_run.txt; \
	status=$$?; \
	grep '^\(PASS\|FAIL\) ' $(BUILD)/logs/summary.txt | grep -v ' tb-build' > $(BUILD)/random_$(RANDOM_BUILD)_result.txt; \
	for target in $$(grep '^FAIL ' $(BUILD)/random_$(RANDOM_BUILD)_result.txt | cut -d' ' -f2); do \
	  log=$(BUILD)/logs/$$target.log; \
	  first=$$(grep -m1 '^MISS \|TB FAIL\|%Error\|Assertion' $$log || tail -n 1 $$log); \
	  echo "RANDOM FAIL $${target#$(RANDOM_PREFIX)} $$first"; \
	done; \
	run=$$(wc -l < $(BUILD)/random_$(RANDOM_BUILD)_result.txt); \
	passed=$$(grep -c '^PASS ' $(BUILD)/random_$(RANDOM_BUILD)_result.txt); \
	echo "top-random $(RANDOM_BUILD): $$run of $(RANDOM_COUNT) run from draw $(RANDOM_START), $$passed passed, $$((run - passed)) failed"; \
	[ $$status -eq 0 ] && [ $$run -eq $(RANDOM_COUNT) ]

# Throughput targets of use case 2 on the 200,000-nonzero tensors
PERF_CASES := perf_zipf_full_200k perf_zipf_flat_200k perf_zipf_reuse_200k

.PHONY: perf
perf: tb-build
	@BUILD="$(BUILD)" JOBS="$(JOBS)" scripts/run_tests.sh $(addprefix top-,$(PERF_CASES))

# -----------------------------------------------------------------------------
# Use case 3 at the top level: per-window partition report
# -----------------------------------------------------------------------------
# Every top-level run records dsk_part's windows and lists. The report
# reuses a run of a throughput tensor when its simulation passed and its
# record is newer than the testbench, and runs it again otherwise. The
# run's own make target fails on the MAC-busy target of use case 2, which
# does not stop the report.
UC3_CASES       := $(PERF_CASES)
UC3_CHECK_CASES := rows_light_k128 fp32_order3_c1_k512_recur perf_zipf_full_600
UC3_IDLE_CASE   := heavy_row_window_k128

.PHONY: uc3-report uc3-check uc3-idle
uc3-report: tb-build
	@stale=""; \
	for name in $(UC3_CASES); do \
	  dir=$(BUILD)/top/$$name; \
	  if grep -qx "TB PASS" $$dir/sim.log 2>/dev/null && \
	     [ $$dir/$(UC3_RECORD) -nt $(BUILD)/tb/Vtb_top ]; then \
	    echo "uc3-report: reusing the run of $$name"; \
	  else \
	    stale="$$stale top-$$name"; \
	  fi; \
	done; \
	if [ -n "$$stale" ]; then \
	  BUILD="$(BUILD)" JOBS="$(JOBS)" scripts/run_tests.sh $$stale || true; \
	fi
	mkdir -p $(BUILD)/uc3
	$(PYTHON) $(UC3_REPORT) --jobs $(JOBS) --compare --json $(BUILD)/uc3/report.json \
	  $(addprefix $(BUILD)/top/,$(UC3_CASES)) | tee $(BUILD)/uc3/report.txt; \
	  exit $${PIPESTATUS[0]}

# Recorder and scorer on short CI cases: windows against the model's split,
# list consistency, and the report printed without judging the targets
uc3-check: $(addprefix top-,$(UC3_CHECK_CASES))
	$(PYTHON) $(UC3_REPORT) --jobs $(JOBS) --compare --no-targets \
	  $(addprefix $(BUILD)/top/,$(UC3_CHECK_CASES))

# Idle time per cluster on full windows with one heavy row each (design
# review DR-23), and the per-cluster counts against the counters
uc3-idle: top-$(UC3_IDLE_CASE)
	$(PYTHON) $(UC3_REPORT) --idle $(BUILD)/top/$(UC3_IDLE_CASE)

# -----------------------------------------------------------------------------
# Port rule checker self-test
# -----------------------------------------------------------------------------
TB_RULES_FILES := $(TB_DIR)/tb_pkg.sv $(TB_DIR)/tb_axi_mem.sv $(TB_DIR)/tb_mem_rules.sv \
                  $(TB_DIR)/tb_rules_selftest.sv

UNIT_TESTS += tb-rules-selftest

.PHONY: tb-rules-selftest
tb-rules-selftest: $(BUILD)/tb/rules/Vtb_rules_selftest
	$(BUILD)/tb/rules/Vtb_rules_selftest $(VSIM_RUN)

$(BUILD)/tb/rules/Vtb_rules_selftest: $(TB_RULES_FILES)
	mkdir -p $(BUILD)/tb/rules
	$(VERILATOR) $(VSIM_FLAGS) $(TB_RULES_FILES) --top-module tb_rules_selftest \
	  -Mdir $(BUILD)/tb/rules

# -----------------------------------------------------------------------------
# Deliberate faults for the port rules: make tb-fault-wb_strobe_word
# -----------------------------------------------------------------------------
# Each fault of dv/tb/faults.tsv is applied to a copy of the tree in its own
# folder and its case runs there. The target passes only when the case stops
# on the fault's rule.
TB_FAULT_TABLE := $(TB_DIR)/faults.tsv
TB_FAULTS      := $(shell awk -F '\t' '!/^#/ && NF > 1 && $$1 != "id" { print $$1 }' $(TB_FAULT_TABLE))

.PHONY: tb-faults $(addprefix tb-fault-,$(TB_FAULTS))
tb-faults:
	@failed=0; \
	for fault in $(TB_FAULTS); do \
	  $(PYTHON) $(TB_DIR)/fault.py $$fault $(BUILD) --jobs $(JOBS) || failed=$$((failed + 1)); \
	done; \
	[ $$failed -eq 0 ] || { echo "tb-faults: $$failed of $(words $(TB_FAULTS)) faults not caught"; exit 1; }

$(addprefix tb-fault-,$(TB_FAULTS)): tb-fault-%:
	@$(PYTHON) $(TB_DIR)/fault.py $* $(BUILD) --jobs $(JOBS)
