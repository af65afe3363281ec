# =============================================================================
# unit.mk : dsk_rowcache unit tests
# =============================================================================

UNIT_TESTS += test-rowcache test-rowcache-2cl

RC_BUILD := $(BUILD)/rowcache
RC_FILES := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) \
            $(shell cat rtl/rowcache/dsk_rowcache.f) \
            dv/unit/rowcache/tb_rowcache.sv

.PHONY: test-rowcache test-rowcache-2cl

# $(1) build folder, $(2) extra Verilator options
define rc_build
	mkdir -p $(1)
	$(VERILATOR) $(VSIM_FLAGS) -Idv/unit/rowcache --top-module tb_rowcache \
	  -Mdir $(1) -o Vtb_rowcache $(2) $(RC_FILES)
endef

$(RC_BUILD)/cl8/Vtb_rowcache: $(RC_FILES) dv/unit/rowcache/tb_rowcache_tests.svh
	$(call rc_build,$(RC_BUILD)/cl8,)

test-rowcache: $(RC_BUILD)/cl8/Vtb_rowcache
	$(RC_BUILD)/cl8/Vtb_rowcache $(VSIM_RUN)

# Layout configuration: two clusters, 512-nonzero window, four key banks
$(RC_BUILD)/cl2/Vtb_rowcache: $(RC_FILES) dv/unit/rowcache/tb_rowcache_tests.svh
	$(call rc_build,$(RC_BUILD)/cl2,-GN_CLUSTERS=2 -GWINDOW_NNZ=512)

test-rowcache-2cl: $(RC_BUILD)/cl2/Vtb_rowcache
	$(RC_BUILD)/cl2/Vtb_rowcache $(VSIM_RUN)
