# =============================================================================
# unit.mk : dsk_cmd unit test
# =============================================================================

UNIT_TESTS += test-cmd

CMD_BUILD := $(BUILD)/cmd
CMD_SRC   := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) \
             $(shell cat rtl/cmd/dsk_cmd.f) dv/unit/cmd/tb_cmd.sv

$(CMD_BUILD)/Vtb_cmd: $(CMD_SRC)
	mkdir -p $(CMD_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_cmd -Mdir $(CMD_BUILD) \
	  -o Vtb_cmd $(CMD_SRC)

.PHONY: test-cmd
test-cmd: $(CMD_BUILD)/Vtb_cmd
	$(CMD_BUILD)/Vtb_cmd $(VSIM_RUN)
