# =============================================================================
# unit.mk : dsk_sched unit tests
# =============================================================================

UNIT_TESTS += test-sched test-sched-2cl

UNIT_TESTS += test-sched-throughput test-sched-rows test-sched-index test-sched-victims

SCHED_BUILD := $(BUILD)/sched
SCHED_SRCS  := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) \
               $(shell cat rtl/sched/dsk_sched.f) dv/unit/sched/tb_dsk_sched.sv

.PHONY: test-sched test-sched-2cl test-sched-throughput test-sched-rows test-sched-index \
        test-sched-victims test-sched-victims-wide
$(SCHED_BUILD)/cl8/tb_dsk_sched: $(SCHED_SRCS)
	mkdir -p $(SCHED_BUILD)/cl8
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_dsk_sched -Mdir $(SCHED_BUILD)/cl8 \
	  -o tb_dsk_sched $(SCHED_SRCS)

test-sched: $(SCHED_BUILD)/cl8/tb_dsk_sched
	$(SCHED_BUILD)/cl8/tb_dsk_sched $(VSIM_RUN)

# Layout configuration: two clusters, 512-nonzero window
$(SCHED_BUILD)/cl2/tb_dsk_sched: $(SCHED_SRCS)
	mkdir -p $(SCHED_BUILD)/cl2
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_dsk_sched -Mdir $(SCHED_BUILD)/cl2 \
	  -GN_CLUSTERS=2 -GWINDOW_NNZ=512 -o tb_dsk_sched $(SCHED_SRCS)

test-sched-2cl: $(SCHED_BUILD)/cl2/tb_dsk_sched
	$(SCHED_BUILD)/cl2/tb_dsk_sched $(VSIM_RUN)

# Schedule time of full windows at k = 128 FP32
test-sched-throughput: $(SCHED_BUILD)/cl8/tb_dsk_sched
	$(SCHED_BUILD)/cl8/tb_dsk_sched $(VSIM_RUN) +throughput

# Schedule time of windows of many rows (design review DR-19)
test-sched-rows: $(SCHED_BUILD)/cl8/tb_dsk_sched
	$(SCHED_BUILD)/cl8/tb_dsk_sched $(VSIM_RUN) +rows

# Schedule time of windows whose rows all take victims, held to the rate of
# the rows cases
test-sched-victims: $(SCHED_BUILD)/cl2/tb_dsk_sched
	$(SCHED_BUILD)/cl2/tb_dsk_sched $(VSIM_RUN) +victims

# The same with sixteen rows per cluster, more than the victim queue holds,
# which misses that rate
KNOWN_ISSUE_TESTS += test-sched-victims-wide

test-sched-victims-wide: $(SCHED_BUILD)/cl2/tb_dsk_sched
	$(SCHED_BUILD)/cl2/tb_dsk_sched $(VSIM_RUN) +victims_wide

# Key index bank alone, against a model of its entries
SCHED_INDEX_SRCS := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) \
                    rtl/sched/dsk_sched_index.sv dv/unit/sched/tb_dsk_sched_index.sv

$(SCHED_BUILD)/index/tb_dsk_sched_index: $(SCHED_INDEX_SRCS)
	mkdir -p $(SCHED_BUILD)/index
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_dsk_sched_index -Mdir $(SCHED_BUILD)/index \
	  -o tb_dsk_sched_index $(SCHED_INDEX_SRCS)

test-sched-index: $(SCHED_BUILD)/index/tb_dsk_sched_index
	$(SCHED_BUILD)/index/tb_dsk_sched_index $(VSIM_RUN)
