# =============================================================================
# unit.mk : dsk_acc unit test
# =============================================================================

UNIT_TESTS += test-acc

ACC_BUILD := $(BUILD)/acc
ACC_SRC   := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) \
             $(shell cat rtl/acc/dsk_acc.f) dv/unit/acc/tb_acc.sv

$(ACC_BUILD)/Vtb_acc: $(ACC_SRC)
	mkdir -p $(ACC_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_acc -Mdir $(ACC_BUILD) \
	  -o Vtb_acc $(ACC_SRC)

.PHONY: test-acc
test-acc: $(ACC_BUILD)/Vtb_acc
	$(ACC_BUILD)/Vtb_acc $(VSIM_RUN)
