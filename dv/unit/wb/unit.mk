# =============================================================================
# unit.mk : dsk_wb unit test
# =============================================================================

UNIT_TESTS += test-wb

WB_BUILD := $(BUILD)/wb
WB_SRC   := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) \
            $(shell cat rtl/wb/dsk_wb.f) dv/unit/wb/tb_wb.sv

$(WB_BUILD)/Vtb_wb: $(WB_SRC)
	mkdir -p $(WB_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_wb -Mdir $(WB_BUILD) \
	  -o Vtb_wb $(WB_SRC)

.PHONY: test-wb
test-wb: $(WB_BUILD)/Vtb_wb
	$(WB_BUILD)/Vtb_wb $(VSIM_RUN)
