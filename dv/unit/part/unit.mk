# =============================================================================
# unit.mk : dsk_part unit tests
# =============================================================================

UNIT_TESTS += test-part test-part-2cl

PART_BUILD := $(BUILD)/part
PART_SRCS  := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) \
              $(shell cat rtl/part/dsk_part.f) dv/unit/part/tb_dsk_part.sv

.PHONY: test-part test-part-2cl
test-part:
	mkdir -p $(PART_BUILD)/cl8
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_dsk_part -Mdir $(PART_BUILD)/cl8 \
	  -o tb_dsk_part $(PART_SRCS)
	$(PART_BUILD)/cl8/tb_dsk_part $(VSIM_RUN)

# Layout configuration: two clusters, 512-nonzero window
test-part-2cl:
	mkdir -p $(PART_BUILD)/cl2
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_dsk_part -Mdir $(PART_BUILD)/cl2 \
	  -GN_CLUSTERS=2 -GWINDOW_NNZ=512 -o tb_dsk_part $(PART_SRCS)
	$(PART_BUILD)/cl2/tb_dsk_part $(VSIM_RUN)
