# =============================================================================
# unit.mk : dsk_sched unit tests
# =============================================================================

UNIT_TESTS += test-sched test-sched-2cl

# Known issue: a full window at k = 128 FP32 takes 442 to 529 cycles from
# acceptance to release against a budget of 448. Each cluster reads one
# record per cycle, reads lost on a shared bank stall its rotation, and one
# open pipeline serves all clusters.
KNOWN_ISSUE_TESTS += test-sched-throughput

SCHED_BUILD := $(BUILD)/sched
SCHED_SRCS  := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) \
               $(shell cat rtl/sched/dsk_sched.f) dv/unit/sched/tb_dsk_sched.sv

.PHONY: test-sched test-sched-2cl test-sched-throughput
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
