# =============================================================================
# formal.mk : SymbiYosys proofs at the formal size
# =============================================================================

FORMAL_BUILD  := $(BUILD)/formal
FORMAL_PROOFS := axi:read axi:write axi:reset axi:cover \
                 wb:order wb:mem wb:cover \
                 part:owner part:cover \
                 sched:once sched:bound sched:cover

# One line per proof. A failed, errored, timed-out or undecided proof fails
# the target, and so does a proof whose status cannot be read.
.PHONY: formal
formal:
	@mkdir -p $(FORMAL_BUILD); \
	failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  unit=$${proof%%:*}; task=$${proof##*:}; \
	  dir=$(FORMAL_BUILD)/$${unit}_$${task}; \
	  rm -rf $$dir; \
	  sby -f formal/$$unit/$$unit.sby $$task -d $$dir > $$dir.log 2>&1; \
	  result=$$(head -n 1 $$dir/status 2>/dev/null | cut -d ' ' -f 1); \
	  [ -n "$$result" ] || result=ERROR; \
	  mode=$$(awk -v t="$$task:" '$$1 == t && $$2 == "mode" { print $$3 }' \
	          formal/$$unit/$$unit.sby); \
	  depth=$$(awk -v t="$$task:" '$$1 == t && $$2 == "depth" { print $$3 }' \
	           formal/$$unit/$$unit.sby); \
	  printf 'formal %-16s %-6s depth %-4s %s\n' "$$proof" "$$mode" "$$depth" "$$result"; \
	  [ "$$result" = PASS ] || failed=$$((failed + 1)); \
	done; \
	if [ $$failed -ne 0 ]; then \
	  echo "formal: $$failed of $(words $(FORMAL_PROOFS)) proofs did not pass"; exit 1; \
	fi; \
	echo "formal: all $(words $(FORMAL_PROOFS)) proofs passed"
