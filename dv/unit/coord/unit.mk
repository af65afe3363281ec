# =============================================================================
# unit.mk : dsk_coord unit test
# =============================================================================

UNIT_TESTS += test-coord

COORD_BUILD := $(BUILD)/coord
COORD_SRC   := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) \
               $(shell cat rtl/coord/dsk_coord.f) dv/unit/coord/tb_coord.sv

$(COORD_BUILD)/Vtb_coord: $(COORD_SRC)
	mkdir -p $(COORD_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_coord -Mdir $(COORD_BUILD) \
	  -o Vtb_coord $(COORD_SRC)

.PHONY: test-coord
test-coord: $(COORD_BUILD)/Vtb_coord
	$(COORD_BUILD)/Vtb_coord $(VSIM_RUN)
