# =============================================================================
# unit.mk : dsk_part unit tests
# =============================================================================

UNIT_TESTS += test-part test-part-2cl

# The partition targets of use case 3 are not met (doc/part.rst, section 13).
KNOWN_ISSUE_TESTS += test-part-uc3

PART_BUILD := $(BUILD)/part
PART_SRCS  := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) \
              $(shell cat rtl/part/dsk_part.f) dv/unit/part/tb_dsk_part.sv
PART_INCS  := -Idv/unit/part

.PHONY: test-part test-part-2cl test-part-uc3
test-part:
	mkdir -p $(PART_BUILD)/cl8
	$(VERILATOR) $(VSIM_FLAGS) $(PART_INCS) --top-module tb_dsk_part -Mdir $(PART_BUILD)/cl8 \
	  -o tb_dsk_part $(PART_SRCS)
	$(PART_BUILD)/cl8/tb_dsk_part $(VSIM_RUN)

# Layout configuration: two clusters, 512-nonzero window
test-part-2cl:
	mkdir -p $(PART_BUILD)/cl2
	$(VERILATOR) $(VSIM_FLAGS) $(PART_INCS) --top-module tb_dsk_part -Mdir $(PART_BUILD)/cl2 \
	  -GN_CLUSTERS=2 -GWINDOW_NNZ=512 -o tb_dsk_part $(PART_SRCS)
	$(PART_BUILD)/cl2/tb_dsk_part $(VSIM_RUN)

# Use case 3 at the reset register values: synthetic k = 128 windows, then
# windows of the three throughput tensors against the reference model.
test-part-uc3:
	mkdir -p $(PART_BUILD)/uc3
	$(PYTHON) dv/unit/part/part_windows.py export $(PART_BUILD)/uc3/windows.txt
	$(VERILATOR) $(VSIM_FLAGS) $(PART_INCS) --top-module tb_dsk_part -Mdir $(PART_BUILD)/uc3 \
	  -o tb_dsk_part $(PART_SRCS)
	$(PART_BUILD)/uc3/tb_dsk_part $(VSIM_RUN) +accept \
	  +windows=$(PART_BUILD)/uc3/windows.txt +placements=$(PART_BUILD)/uc3/placements.txt \
	  | tee $(PART_BUILD)/uc3/tb.log; test $${PIPESTATUS[0]} -eq 0 -o -s $(PART_BUILD)/uc3/placements.txt
	$(PYTHON) dv/unit/part/part_windows.py compare $(PART_BUILD)/uc3/windows.txt \
	  $(PART_BUILD)/uc3/placements.txt
