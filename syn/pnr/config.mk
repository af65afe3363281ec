# =============================================================================
# config.mk : OpenROAD flow settings for one unit of the layout configuration
# =============================================================================

# The layout configuration (two clusters, 512-nonzero window) is laid out unit
# by unit from this file. DSK_UNIT names the unit. dsk_pe is laid out as its
# lane and its cluster front end, which places the routed lanes as macros.
# make synth uses the same file with DSK_CONFIG = product.

DSK_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
DSK_UNIT   ?= dsk_cmd
DSK_CONFIG ?= layout

export PLATFORM        = asap7
export DESIGN_NAME     = $(DSK_UNIT)
export DESIGN_NICKNAME = $(DSK_UNIT)

# -----------------------------------------------------------------------------
# Sources and parameters
# -----------------------------------------------------------------------------
export VERILOG_FILES      = $(addprefix $(DSK_ROOT)/,$(shell cat $(DSK_ROOT)/rtl/dsk_top.f))
export SDC_FILE           = $(DSK_ROOT)/syn/dsk.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

ifeq ($(DSK_CONFIG),product)
CLUSTERS = 8
WINDOW   = 2048
else
CLUSTERS = 2
WINDOW   = 512
endif

PARAMS_dsk_cmd      = N_CLUSTERS $(CLUSTERS) WINDOW_NNZ $(WINDOW) RC_LINES 4096 ACC_LINES 512
PARAMS_dsk_window   = N_CLUSTERS $(CLUSTERS) WINDOW_NNZ $(WINDOW)
PARAMS_dsk_part     = N_CLUSTERS $(CLUSTERS) WINDOW_NNZ $(WINDOW)
PARAMS_dsk_sched    = N_CLUSTERS $(CLUSTERS) WINDOW_NNZ $(WINDOW) ACC_LINES 512
PARAMS_dsk_rowcache = N_CLUSTERS $(CLUSTERS) WINDOW_NNZ $(WINDOW)
PARAMS_dsk_pe       = N_CLUSTERS $(CLUSTERS)
PARAMS_dsk_acc      = N_CLUSTERS $(CLUSTERS)
PARAMS_dsk_wb       = N_CLUSTERS $(CLUSTERS)
PARAMS_dsk_top      = N_CLUSTERS $(CLUSTERS) WINDOW_NNZ $(WINDOW)

# Submodules laid out alone take the parameters of their instance in the
# configuration (dsk_window_table as the output-key table, the larger one,
# dsk_sched_banks as the row table, the wider one, and a per-cluster
# submodule as cluster 0). dsk_axi_wr, dsk_coord_mul, dsk_coord_sum and
# dsk_wb_fadd take their defaults there, and dsk_pe_lane and dsk_pe_cluster
# have no parameter, so they need no line.
PARAMS_dsk_window_table   = SETS $(shell expr $(WINDOW) / 4) EPOCH_W 12 PREV_LOOKUP 1
PARAMS_dsk_axi_rd         = N_IDS 64 ROW_MIN_IDS 32
PARAMS_dsk_coord_stream   = BEATS 32 REQ_BEATS 8
PARAMS_dsk_part_build     = N_CLUSTERS $(CLUSTERS) WINDOW_NNZ $(WINDOW)
PARAMS_dsk_part_pass      = N_CLUSTERS $(CLUSTERS) WINDOW_NNZ $(WINDOW)
PARAMS_dsk_part_hist      = N_CLUSTERS $(CLUSTERS)
PARAMS_dsk_part_fill      = N_CLUSTERS $(CLUSTERS) WINDOW_NNZ $(WINDOW)
PARAMS_dsk_part_out       = N_CLUSTERS $(CLUSTERS) WINDOW_NNZ $(WINDOW)
PARAMS_dsk_part_tables    = N_CLUSTERS $(CLUSTERS) WINDOW_NNZ $(WINDOW)
PARAMS_dsk_part_seed      = N_CLUSTERS $(CLUSTERS) WINDOW_NNZ $(WINDOW)
PARAMS_dsk_part_stop      = N_CLUSTERS $(CLUSTERS)
PARAMS_dsk_sched_keys     = WINDOW_NNZ $(WINDOW)
PARAMS_dsk_sched_banks    = WIDTH 59 WINDOW_NNZ $(WINDOW) BANKS $(shell expr 2 \* $(CLUSTERS)) \
                            READERS $(shell expr 2 \* $(CLUSTERS))
PARAMS_dsk_sched_cluster  = N_CLUSTERS $(CLUSTERS) WINDOW_NNZ $(WINDOW) ACC_LINES 512 \
                            CLUSTER 0 OPEN_ROWS 8 READ_PORTS 2 OPEN_LANES 2
PARAMS_dsk_sched_resident = ACC_LINES 512 LOC_W 10
PARAMS_dsk_rowcache_data  = N_CLUSTERS $(CLUSTERS) BANKS 16 BANK_LINES 256
PARAMS_dsk_rowcache_keys  = N_CLUSTERS $(CLUSTERS) WINDOW_NNZ $(WINDOW)
PARAMS_dsk_rowcache_slots = RC_LINES 4096 MSHRS 32
PARAMS_dsk_rowcache_port  = MSHRS 32
PARAMS_dsk_rowcache_fetch = MSHRS 32
PARAMS_dsk_rowcache_walk  = WINDOW_NNZ $(WINDOW)
PARAMS_dsk_acc_cluster    = CLUSTER 0 BANKS 4 BANK_LINES 128
PARAMS_dsk_acc_wbb        = BANKS 4 WBB_DEPTH 12
PARAMS_dsk_wb_order       = ENTRIES 64 BUCKETS 256 MAX_ROWS 128
PARAMS_dsk_wb_addr        = ENT_W 6
PARAMS_dsk_wb_buf         = MERGE_LINES 512 ENTRIES 64 BANKS 8
PARAMS_dsk_wb_table       = ENTRIES 64
export VERILOG_TOP_PARAMS = $(PARAMS_$(DSK_UNIT))

# Flat, dsk_sched reached ABC as one network that did not map in 30 minutes,
# so the unit is mapped module by module (modules under the platform's keep
# size are still flattened). Each resident-row module then took about 13
# minutes under the speed script, so the unit is mapped with the area script.
# dsk_sched_cluster, laid out alone, is mapped as its unit is.
# dsk_acc is eight copies of one cluster, and ABC maps each cluster alone.
HIER_dsk_sched         = 1
AREA_dsk_sched         = 1
HIER_dsk_sched_cluster = 1
AREA_dsk_sched_cluster = 1
HIER_dsk_acc           = 1
KEEP_dsk_acc           = 10000

# At product size the flat dsk_part was still in ABC after 105 minutes, so
# it is mapped module by module with the area script as dsk_sched is. The
# two-cluster unit maps flat in a few minutes and keeps the speed script.
ifeq ($(DSK_CONFIG),product)
HIER_dsk_part          = 1
AREA_dsk_part          = 1
endif
export SYNTH_HIERARCHICAL      ?= $(or $(HIER_$(DSK_UNIT)),0)
export ABC_AREA                ?= $(or $(AREA_$(DSK_UNIT)),0)
ifneq ($(KEEP_$(DSK_UNIT)),)
export SYNTH_MINIMUM_KEEP_SIZE ?= $(KEEP_$(DSK_UNIT))
endif

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
DSK_MACROS = fakeram7_256x256 fakeram7_128x64 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach m,$(DSK_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(DSK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# In layout the cluster front end places the lane routed by the dsk_pe_lane
# run. Synthesis keeps the lanes as logic.
DSK_LANE_MACRO   ?= 0
DSK_LANE_RESULTS ?= $(DSK_ROOT)/build_pnr/dsk_pe_lane/results/asap7/dsk_pe_lane/base
ifeq ($(DSK_UNIT)$(DSK_LANE_MACRO),dsk_pe_cluster1)
export ADDITIONAL_LEFS += $(DSK_LANE_RESULTS)/dsk_pe_lane.lef
DSK_LANE_WC_LIB = $(DSK_LANE_RESULTS)/dsk_pe_lane_WC.lib
DSK_LANE_BC_LIB = $(DSK_LANE_RESULTS)/dsk_pe_lane_BC.lib
export ADDITIONAL_LIBS += $(DSK_LANE_WC_LIB)
export ADDITIONAL_GDS  += $(DSK_LANE_RESULTS)/6_final.gds
endif

# The slot manager's 224 tag and state tiles at a 2 um halo left no rows
# inside the macro block, and detailed placement in CTS found no site for a
# long-wire buffer there, so its halo is wider.
HALO_dsk_rowcache_slots = 6 6
# dsk_part_build's clock load buffer and dsk_part_out's output buffers found
# no site between macros at the default halo and utilization.
HALO_dsk_part_build     = 6 6
HALO_dsk_part_out       = 4 4
# dsk_window ended global routing congested at 30% around the write data
# of its output-key table macros.
HALO_dsk_window         = 4 4
export MACRO_PLACE_HALO = $(or $(HALO_$(DSK_UNIT)),2 2)

# The beat buffer of dsk_coord_stream writes response data from its input
# ports straight into 12 register-file tiles. Against the 150 ps input
# minimum and the tiles' clock latency, 664 data pins needed hold buffers,
# and the repair stopped at its default limit of 20% of the instances with
# -29 ps left, so its repair may insert up to 40%.
HOLDBUF_dsk_coord_stream = 40
ifneq ($(HOLDBUF_$(DSK_UNIT)),)
export DSK_HOLD_BUFFER_PERCENT = $(HOLDBUF_$(DSK_UNIT))
export PRE_CTS_TCL          = $(DSK_ROOT)/syn/pnr/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(DSK_ROOT)/syn/pnr/hold_buffers.tcl
endif
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# The fakeram Liberty has one corner, so it serves both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(filter-out $(DSK_LANE_WC_LIB),$(ADDITIONAL_LIBS)) $(DSK_LANE_BC_LIB)

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
UTIL_dsk_window   = 20
UTIL_dsk_window_table = 30
UTIL_dsk_acc_cluster  = 30
UTIL_dsk_rowcache = 30
UTIL_dsk_acc      = 30
UTIL_dsk_pe_cluster = 30
# dsk_part stopped in global routing on congestion at 45%; its submodules
# start lower.
UTIL_dsk_part_pass  = 35
UTIL_dsk_part_build = 25
UTIL_dsk_part_hist  = 35
UTIL_dsk_part_out   = 30
# Small submodules whose area is mostly RAM macros found no macro tiling at
# 45%, so their cores are sized with room around the macros.
UTIL_dsk_sched_banks   = 20
UTIL_dsk_rowcache_walk = 20
UTIL_dsk_rowcache_keys = 20
UTIL_dsk_rowcache_slots = 20
UTIL_dsk_part_fill     = 20
UTIL_dsk_coord_stream  = 20
export CORE_UTILIZATION  = $(or $(UTIL_$(DSK_UNIT)),45)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY_LB_ADDON = 0.20
