# =============================================================================
# unit.mk : dsk_sched unit tests
# =============================================================================

UNIT_TESTS += test-sched test-sched-2cl

# Known issue: the walk reaches 0.96 to 0.99 nonzeros per cycle, short of one.
KNOWN_ISSUE_TESTS += test-sched-throughput

SCHED_BUILD := $(BUILD)/sched
SCHED_SRCS  := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) \
               $(shell cat rtl/sched/dsk_sched.f) dv/unit/sched/tb_dsk_sched.sv

.PHONY: test-sched test-sched-2cl test-sched-throughput
test-sched:
	mkdir -p $(SCHED_BUILD)/cl8
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_dsk_sched -Mdir $(SCHED_BUILD)/cl8 \
	  -o tb_dsk_sched $(SCHED_SRCS)
	$(SCHED_BUILD)/cl8/tb_dsk_sched $(VSIM_RUN)

# Layout configuration: two clusters, 512-nonzero window
test-sched-2cl:
	mkdir -p $(SCHED_BUILD)/cl2
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_dsk_sched -Mdir $(SCHED_BUILD)/cl2 \
	  -GN_CLUSTERS=2 -GWINDOW_NNZ=512 -o tb_dsk_sched $(SCHED_SRCS)
	$(SCHED_BUILD)/cl2/tb_dsk_sched $(VSIM_RUN)

# Schedule rate with free queues, same build as test-sched
test-sched-throughput: test-sched
	$(SCHED_BUILD)/cl8/tb_dsk_sched $(VSIM_RUN) +throughput
