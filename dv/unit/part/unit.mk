# =============================================================================
# unit.mk : dsk_part unit tests
# =============================================================================

UNIT_TESTS += test-part test-part-2cl

# The partition targets of use case 3 are missed on the sample of the test
# plan, section 6.2.
KNOWN_ISSUE_TESTS += test-part-uc3

PART_BUILD := $(BUILD)/part
PART_PY    := $(PYTHON) dv/unit/part/part_windows.py
PART_SRCS  := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) \
              $(shell cat rtl/part/dsk_part.f) dv/unit/part/tb_dsk_part.sv
PART_INCS  := -Idv/unit/part

# $(1) build folder, $(2) extra Verilator options
define part_build
	mkdir -p $(1)
	$(VERILATOR) $(VSIM_FLAGS) $(PART_INCS) --top-module tb_dsk_part -Mdir $(1) \
	  -o tb_dsk_part $(2) $(PART_SRCS)
endef

# $(1) build folder, $(2) script name, $(3) checker options
define part_run
	$(1)/tb_dsk_part $(VSIM_RUN) +script=$(1)/$(2).txt +results=$(1)/$(2).out \
	  | tee $(1)/$(2).log; test $${PIPESTATUS[0]} -eq 0 -o -s $(1)/$(2).out
	$(PART_PY) check $(1)/$(2).txt $(1)/$(2).out $(3) | tee $(1)/$(2).check; \
	  test $${PIPESTATUS[0]} -eq 0 && grep -q "^tb_dsk_part: .*, 0 errors" $(1)/$(2).log
endef

.PHONY: test-part test-part-2cl test-part-uc3

# Directed and random windows, then the first windows of each throughput
# tensor as the CI share of use case 3
test-part:
	$(PART_PY) selftest
	$(call part_build,$(PART_BUILD)/cl8,)
	$(PART_PY) directed $(PART_BUILD)/cl8/directed.txt
	$(PART_PY) uc3 $(PART_BUILD)/cl8/uc3_ci.txt --ci
	$(call part_run,$(PART_BUILD)/cl8,directed,)
	$(call part_run,$(PART_BUILD)/cl8,uc3_ci,)

# Layout configuration: two clusters, 512-nonzero window
test-part-2cl:
	$(call part_build,$(PART_BUILD)/cl2,-GN_CLUSTERS=2 -GWINDOW_NNZ=512)
	$(PART_PY) directed $(PART_BUILD)/cl2/directed.txt --small
	$(call part_run,$(PART_BUILD)/cl2,directed,--small)

# Use case 3 at the reset register values on the whole sample of the test
# plan, judged per window
test-part-uc3:
	$(call part_build,$(PART_BUILD)/uc3,)
	$(PART_PY) uc3 $(PART_BUILD)/uc3/uc3.txt
	$(call part_run,$(PART_BUILD)/uc3,uc3,--uc3)
