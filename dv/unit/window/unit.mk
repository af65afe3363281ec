# =============================================================================
# unit.mk : dsk_window unit tests, small and product sizes
# =============================================================================

UNIT_TESTS += test-window

WINDOW_BUILD := $(BUILD)/window
WINDOW_SRC   := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) \
                $(shell cat rtl/window/dsk_window.f) dv/unit/window/tb_window.sv

# Window of 32 with a 5-bit epoch, so the epoch wraps within the test
$(WINDOW_BUILD)/small/Vtb_window: $(WINDOW_SRC)
	mkdir -p $(WINDOW_BUILD)/small
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_window -Mdir $(WINDOW_BUILD)/small \
	  -GN_CLUSTERS=2 -GWINDOW_NNZ=32 -GEPOCH_W=5 -GPRODUCT=0 -o Vtb_window $(WINDOW_SRC)

$(WINDOW_BUILD)/product/Vtb_window: $(WINDOW_SRC)
	mkdir -p $(WINDOW_BUILD)/product
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_window -Mdir $(WINDOW_BUILD)/product \
	  -GN_CLUSTERS=8 -GWINDOW_NNZ=2048 -GEPOCH_W=12 -GPRODUCT=1 -o Vtb_window $(WINDOW_SRC)

.PHONY: test-window test-window-small test-window-product
test-window-small: $(WINDOW_BUILD)/small/Vtb_window
	$(WINDOW_BUILD)/small/Vtb_window $(VSIM_RUN)

test-window-product: $(WINDOW_BUILD)/product/Vtb_window
	$(WINDOW_BUILD)/product/Vtb_window $(VSIM_RUN)

test-window: test-window-small test-window-product
