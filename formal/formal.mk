# =============================================================================
# formal.mk : SymbiYosys proofs and mutant equivalence proofs
# =============================================================================

FORMAL_BUILD  := $(BUILD)/formal
FORMAL_PROOFS := axi:read axi:write axi:reset axi:cover \
                 wb:order wb:mem wb:cover \
                 part:owner part:cover \
                 sched:once sched:bound sched:cover \
                 coord:idle coord:cover

# -----------------------------------------------------------------------------
# One proof: formal_one UNIT TASK
# -----------------------------------------------------------------------------
# Prints one line with mode, depth, status and wall time. A failed, errored,
# timed-out or undecided proof returns non-zero, and so does a proof whose
# status cannot be read.
define formal_one
  unit=$(1); task=$(2); \
  dir=$(FORMAL_BUILD)/$${unit}_$${task}; \
  mkdir -p $(FORMAL_BUILD); rm -rf $$dir; \
  start=$$(date +%s); \
  sby -f formal/$$unit/$$unit.sby $$task -d $$dir > $$dir.log 2>&1; \
  seconds=$$(( $$(date +%s) - start )); \
  result=$$(head -n 1 $$dir/status 2>/dev/null | cut -d ' ' -f 1); \
  [ -n "$$result" ] || result=ERROR; \
  mode=$$(awk -v t="$$task:" '$$1 == t && $$2 == "mode" { print $$3 }' \
          formal/$$unit/$$unit.sby); \
  depth=$$(awk -v t="$$task:" '$$1 == t && $$2 == "depth" { print $$3 }' \
           formal/$$unit/$$unit.sby); \
  [ -n "$$depth" ] || depth=none; \
  printf 'formal %-16s %-6s depth %-4s %-8s %6d s\n' "$$unit:$$task" "$$mode" "$$depth" "$$result" "$$seconds"; \
  [ "$$result" = PASS ]
endef

.PHONY: formal
formal:
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  ( $(call formal_one,$${proof%%:*},$${proof##*:}) ) || failed=$$((failed + 1)); \
	done; \
	if [ $$failed -ne 0 ]; then \
	  echo "formal: $$failed of $(words $(FORMAL_PROOFS)) proofs did not pass"; exit 1; \
	fi; \
	echo "formal: all $(words $(FORMAL_PROOFS)) proofs passed"

# make formal-sched-bound runs the proof sched:bound alone
FORMAL_ONE := $(addprefix formal-,$(subst :,-,$(FORMAL_PROOFS)))
.PHONY: $(FORMAL_ONE)
$(FORMAL_ONE): formal-%:
	@proof=$*; $(call formal_one,$${proof%%-*},$${proof#*-})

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
