# =============================================================================
# unit.mk : dsk_rowcache unit test
# =============================================================================

UNIT_TESTS += test-rowcache

RC_BUILD := $(BUILD)/rowcache
RC_FILES := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) \
            $(shell cat rtl/rowcache/dsk_rowcache.f) \
            dv/unit/rowcache/tb_rowcache.sv

.PHONY: test-rowcache

$(RC_BUILD)/Vtb_rowcache: $(RC_FILES) dv/unit/rowcache/tb_rowcache_tests.svh
	mkdir -p $(RC_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) -Idv/unit/rowcache --top-module tb_rowcache \
	  -Mdir $(RC_BUILD) -o Vtb_rowcache $(RC_FILES)

test-rowcache: $(RC_BUILD)/Vtb_rowcache
	$(RC_BUILD)/Vtb_rowcache $(VSIM_RUN)
