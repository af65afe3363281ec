# =============================================================================
# formal.mk : SymbiYosys proofs and mutant equivalence proofs
# =============================================================================

FORMAL_PROOFS := axi:read axi:write axi:reset axi:cover \
                 wb:order wb:mem wb:latency \
                 part:count part:owner part:carry \
                 sched:once sched:bound sched:second sched:cover \
                 coord:idle coord:cover
FORMAL_RUNS   := $(subst :,-,$(FORMAL_PROOFS))
FORMAL_JOBS   ?= 1

# make formal starts the long proofs first
FORMAL_LONG  := part-carry part-count sched-once sched-bound part-owner sched-second wb-latency wb-order sched-cover
FORMAL_ORDER := $(FORMAL_LONG) $(filter-out $(FORMAL_LONG),$(FORMAL_RUNS))

# -----------------------------------------------------------------------------
# Reach tasks
# -----------------------------------------------------------------------------
# A bounded proof names a cover task of the same .sby file that covers the
# trigger of each of its assertions. The cover task runs after the proof at
# the proof's depth, and the proof passes only when sby passes both, so a
# depth that no longer reaches a trigger fails. A proof that fails skips
# its reach task.
FORMAL_REACH_axi-read    := read_reach
FORMAL_REACH_axi-write   := write_reach
FORMAL_REACH_axi-reset   := reset_reach
FORMAL_REACH_wb-order    := cover
FORMAL_REACH_wb-mem      := mem_reach
FORMAL_REACH_wb-latency  := latency_reach
FORMAL_REACH_part-count  := count_reach
FORMAL_REACH_part-owner  := owner_reach
FORMAL_REACH_part-carry  := carry_reach
FORMAL_REACH_sched-once  := reach
FORMAL_REACH_sched-bound := bound_reach
FORMAL_REACH_sched-second := second_reach

# -----------------------------------------------------------------------------
# CI depths
# -----------------------------------------------------------------------------
# make formal-ci runs every proof in FORMAL_CI_RUNS at the depth below instead
# of the depth of its .sby file, two at a time, with a shorter solver
# time-out. A proof left out here keeps its full depth. The proofs in
# FORMAL_CI_SKIP take too long for a CI run of ten minutes on two cores at a
# depth that reaches their triggers and run in make formal only.
FORMAL_CI_JOBS    ?= 2
FORMAL_CI_TIMEOUT ?= 1500

FORMAL_CI_DEPTH_axi-read    := 14
FORMAL_CI_DEPTH_axi-write   := 12
FORMAL_CI_DEPTH_wb-mem      := 24

FORMAL_CI_SKIP := wb:order wb:latency part:count part:owner part:carry sched:once sched:bound sched:second

# longest first, so that two jobs finish close together
FORMAL_CI_LONG := sched-cover axi-write axi-read wb-mem
FORMAL_CI_RUNS := $(filter-out $(subst :,-,$(FORMAL_CI_SKIP)), \
                    $(FORMAL_CI_LONG) $(filter-out $(FORMAL_CI_LONG),$(FORMAL_RUNS)))

ifeq ($(FORMAL_CI),1)
  FORMAL_BUILD := $(BUILD)/formal-ci
else
  FORMAL_BUILD := $(BUILD)/formal
endif

# -----------------------------------------------------------------------------
# One proof: formal_one UNIT TASK CI_DEPTH REACH
# -----------------------------------------------------------------------------
# Prints one line with mode, depth, status and wall time and keeps it in
# <unit>_<task>.result. A failed, errored, timed-out or undecided proof
# returns non-zero, and so does a proof whose status cannot be read or whose
# reach task does not pass. In a CI run the .sby file is copied with the
# task's depth and every time-out replaced.
define formal_one
  unit=$(1); task=$(2); reach=$(4); \
  dir=$(FORMAL_BUILD)/$${unit}_$${task}; \
  mkdir -p $(FORMAL_BUILD); rm -rf $$dir $$dir.result $$dir.reach $$dir.reach.sby; \
  sby=formal/$$unit/$$unit.sby; \
  if [ "$(FORMAL_CI)" = 1 ]; then \
    sed -E -e 's/^(([~a-z_]+: )?timeout) [0-9]+$$/\1 $(FORMAL_CI_TIMEOUT)/' \
      $(if $(3),-e "s/^$$task: depth [0-9]+$$/$$task: depth $(3)/") \
      $$sby > $$dir.sby; \
    sby=$$dir.sby; \
  fi; \
  mode=$$(awk -v t="$$task:" '$$1 == t && $$2 == "mode" { print $$3 }' $$sby); \
  depth=$$(awk -v t="$$task:" '$$1 == t && $$2 == "depth" { print $$3 }' $$sby); \
  [ -n "$$depth" ] || depth=none; \
  start=$$(date +%s); \
  sby -f $$sby $$task -d $$dir > $$dir.log 2>&1; \
  result=$$(head -n 1 $$dir/status 2>/dev/null | cut -d ' ' -f 1); \
  [ -n "$$result" ] || result=ERROR; \
  note=; \
  if [ -n "$$reach" ] && [ "$$result" = PASS ]; then \
    sed -E -e "s/^$$reach: depth [0-9]+$$/$$reach: depth $$depth/" $$sby > $$dir.reach.sby; \
    sby -f $$dir.reach.sby $$reach -d $$dir.reach > $$dir.reach.log 2>&1; \
    reached=$$(head -n 1 $$dir.reach/status 2>/dev/null | cut -d ' ' -f 1); \
    [ -n "$$reached" ] || reached=ERROR; \
    note=" reach $$reach $$reached"; \
    [ "$$reached" = PASS ] || result=UNREACHED; \
  elif [ -n "$$reach" ]; then \
    note=" reach $$reach not run"; \
  fi; \
  seconds=$$(( $$(date +%s) - start )); \
  printf 'formal %-16s %-6s depth %-4s %-9s %6d s%s\n' \
    "$$unit:$$task" "$$mode" "$$depth" "$$result" "$$seconds" "$$note" | tee $$dir.result; \
  [ "$$result" = PASS ]
endef

# -----------------------------------------------------------------------------
# Summary: formal_summary NAME RUNS
# -----------------------------------------------------------------------------
# Lists every proof in order. A proof without a result line counts as failed.
define formal_summary
  failed=0; \
  echo "$(1) summary:"; \
  for run in $(2); do \
    file=$(FORMAL_BUILD)/$${run/-/_}.result; \
    if [ -s $$file ]; then cat $$file; else echo "formal $${run/-/:} no result"; fi; \
    [ -s $$file ] && [ "$$(awk '{ print $$6 }' $$file)" = PASS ] || failed=$$((failed + 1)); \
  done; \
  if [ $$failed -ne 0 ]; then \
    echo "$(1): $$failed of $(words $(2)) proofs did not pass"; exit 1; \
  fi; \
  echo "$(1): all $(words $(2)) proofs passed"
endef

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
# make formal runs every proof at full depth, FORMAL_JOBS at a time.
# make formal-ci runs them at the CI depths, two at a time.
.PHONY: formal formal-ci
formal:
	@rm -f $(BUILD)/formal/*.result; \
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) FORMAL_CI=0 \
	  $(addprefix formal-,$(FORMAL_ORDER)) 2> /dev/null; \
	$(MAKE) --no-print-directory FORMAL_CI=0 formal-summary NAME=formal RUNS="$(FORMAL_RUNS)"

formal-ci:
	@rm -f $(BUILD)/formal-ci/*.result; \
	start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(FORMAL_CI_JOBS) FORMAL_CI=1 \
	  $(addprefix formal-,$(FORMAL_CI_RUNS)) 2> /dev/null; \
	echo "formal-ci: $$(( $$(date +%s) - start )) s wall"; \
	echo "formal-ci: not run, $(FORMAL_CI_SKIP) (make formal only)"; \
	$(MAKE) --no-print-directory FORMAL_CI=1 formal-summary NAME=formal-ci RUNS="$(FORMAL_CI_RUNS)"

.PHONY: formal-summary
formal-summary:
	@$(call formal_summary,$(NAME),$(RUNS))

# make formal-sched-bound runs the proof sched:bound alone
.PHONY: $(addprefix formal-,$(FORMAL_RUNS))
$(addprefix formal-,$(FORMAL_RUNS)): formal-%:
	@proof=$*; $(call formal_one,$${proof%%-*},$${proof#*-},$(if $(filter 1,$(FORMAL_CI)),$(FORMAL_CI_DEPTH_$*)),$(FORMAL_REACH_$*))

# -----------------------------------------------------------------------------
# Mutant equivalence: make equiv-M17
# -----------------------------------------------------------------------------
# Each proof runs in its own folder, which links rtl/ and holds the mutated
# file in mutant/. eqy prints PASS only when every partition is proved, and
# any other outcome fails the target.
EQUIV_BUILD   := $(BUILD)/equiv
EQUIV_MUTANTS := M06 M17 M27
EQUIV_JOBS    ?= 2

.PHONY: equiv $(addprefix equiv-,$(EQUIV_MUTANTS))
equiv: $(addprefix equiv-,$(EQUIV_MUTANTS))

$(addprefix equiv-,$(EQUIV_MUTANTS)): equiv-%:
	@dir=$(EQUIV_BUILD)/$*; rm -rf $$dir; mkdir -p $$dir; \
	ln -s $(CURDIR)/rtl $$dir/rtl; \
	$(PYTHON) dv/mutants/equiv/apply.py $* $$dir/mutant > $$dir/apply.log || { cat $$dir/apply.log; exit 1; }; \
	start=$$(date +%s); \
	( cd $$dir && eqy -j $(EQUIV_JOBS) -f $(CURDIR)/dv/mutants/equiv/$*/$*.eqy -d run > run.log 2>&1 ); \
	result=$$(awk '/DONE \(/ { sub(/^.*DONE \(/, ""); sub(/,.*$$/, ""); print }' $$dir/run.log | tail -n 1); \
	[ -n "$$result" ] || result=ERROR; \
	printf 'equiv %-4s %-8s %6d s\n' "$*" "$$result" "$$(( $$(date +%s) - start ))"; \
	[ "$$result" = PASS ]

# -----------------------------------------------------------------------------
# Planted faults: make formal-fault-row_uncounted
# -----------------------------------------------------------------------------
# Each fault of formal/faults.tsv is applied to a copy of rtl/ and formal/ in
# its own folder, and its proof runs at the task's full depth. The target
# passes only when the fault's assertion fails with a counterexample.
FAULT_BUILD := $(BUILD)/formal-fault
FAULTS      := $(shell awk -F '\t' '!/^#/ && NF > 1 && $$1 != "id" { print $$1 }' formal/faults.tsv)

.PHONY: formal-faults $(addprefix formal-fault-,$(FAULTS))
formal-faults:
	@failed=0; \
	for fault in $(FAULTS); do \
	  $(PYTHON) formal/fault.py $$fault $(FAULT_BUILD) || failed=$$((failed + 1)); \
	done; \
	[ $$failed -eq 0 ] || { echo "formal-faults: $$failed of $(words $(FAULTS)) faults not caught"; exit 1; }

$(addprefix formal-fault-,$(FAULTS)): formal-fault-%:
	@$(PYTHON) formal/fault.py $* $(FAULT_BUILD)
