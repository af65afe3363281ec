# =============================================================================
# unit.mk : dsk_axi unit test
# =============================================================================

UNIT_TESTS += test-axi

AXI_BUILD := $(BUILD)/axi
AXI_SRC   := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) \
             $(shell cat rtl/axi/dsk_axi.f) dv/unit/axi/tb_axi.sv

$(AXI_BUILD)/Vtb_axi: $(AXI_SRC)
	mkdir -p $(AXI_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_axi -Mdir $(AXI_BUILD) \
	  -o Vtb_axi $(AXI_SRC)

.PHONY: test-axi
test-axi: $(AXI_BUILD)/Vtb_axi
	$(AXI_BUILD)/Vtb_axi $(VSIM_RUN)
