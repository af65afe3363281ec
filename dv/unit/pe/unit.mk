# =============================================================================
# unit.mk : dsk_pe lane and cluster tests
# =============================================================================

UNIT_TESTS += test-pe-lane test-pe-cluster

PE_BUILD := $(BUILD)/pe
PE_DV    := dv/unit/pe
PE_RTL   := rtl/pkg/dsk_pkg.sv $(wildcard rtl/common/*.sv) $(shell cat rtl/pe/dsk_pe.f)

$(PE_BUILD)/lane/tb_pe_lane: $(PE_RTL) $(PE_DV)/tb_pe_lane.sv
	mkdir -p $(PE_BUILD)/lane
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_pe_lane -Mdir $(PE_BUILD)/lane \
	  -o tb_pe_lane $(PE_RTL) $(PE_DV)/tb_pe_lane.sv

$(PE_BUILD)/cluster/tb_pe_cluster: $(PE_RTL) $(PE_DV)/tb_pe_cluster.sv dv/tb/hier.vlt
	mkdir -p $(PE_BUILD)/cluster
	$(VERILATOR) $(VSIM_HIER) --top-module tb_pe_cluster \
	  -Mdir $(PE_BUILD)/cluster -o tb_pe_cluster $(PE_RTL) $(PE_DV)/tb_pe_cluster.sv
	$(call vsim_hier_make,$(PE_BUILD)/cluster,Vtb_pe_cluster)

# Vectors and expected results come from the numerics model.
.PHONY: test-pe-lane
test-pe-lane: $(PE_BUILD)/lane/tb_pe_lane
	$(PYTHON) $(PE_DV)/gen_lane.py --out $(PE_BUILD)/lane_vectors.hex
	$(PE_BUILD)/lane/tb_pe_lane $(VSIM_RUN) +vectors=$(PE_BUILD)/lane_vectors.hex \
	  +results=$(PE_BUILD)/lane_results.hex
	$(PYTHON) $(PE_DV)/check_lane.py --vectors $(PE_BUILD)/lane_vectors.hex \
	  --results $(PE_BUILD)/lane_results.hex

.PHONY: test-pe-cluster
test-pe-cluster: $(PE_BUILD)/cluster/tb_pe_cluster
	$(PYTHON) $(PE_DV)/gen_cluster.py --out $(PE_BUILD)/cluster_jobs.txt
	$(PE_BUILD)/cluster/tb_pe_cluster $(VSIM_RUN) +jobs=$(PE_BUILD)/cluster_jobs.txt
