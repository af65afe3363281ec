# =============================================================================
# sched.sby : dsk_sched issue-once and issue-bound proofs
# =============================================================================

[tasks]
once
bound
second
cover
reach
bound_reach
second_reach

[options]
once: mode bmc
once: depth 31
bound: mode bmc
bound: depth 37
second: mode bmc
second: depth 61
cover: mode cover
cover: depth 30
cover: skip 26
reach: mode cover
reach: depth 31
reach: skip 25
bound_reach: mode cover
bound_reach: depth 37
bound_reach: skip 31
second_reach: mode cover
second_reach: depth 61
second_reach: skip 53
once: timeout 4800
bound: timeout 4800
second: timeout 4800
cover: timeout 1500
reach: timeout 4800
bound_reach: timeout 4800
second_reach: timeout 4800

[engines]
once: abc bmc3
bound: abc bmc3
second: abc bmc3
cover: btor btormc
reach: btor btormc
bound_reach: btor btormc
second_reach: btor btormc

[script]
once: read_slang -D FORMAL -D FV_ONCE_ONE dsk_pkg.sv dsk_arb_fixed.sv dsk_arb_rr.sv dsk_fifo.sv dsk_fifo_ram.sv dsk_ram_1r1w.sv dsk_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dsk_sched_keys.sv dsk_sched_banks.sv dsk_sched_index.sv dsk_sched_open.sv dsk_sched_resident.sv dsk_sched_cluster.sv dsk_sched.sv fv_sched.sv --top fv_sched
bound: read_slang -D FORMAL -D FV_PROGRESS -D FV_BOUND_ONLY dsk_pkg.sv dsk_arb_fixed.sv dsk_arb_rr.sv dsk_fifo.sv dsk_fifo_ram.sv dsk_ram_1r1w.sv dsk_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dsk_sched_keys.sv dsk_sched_banks.sv dsk_sched_index.sv dsk_sched_open.sv dsk_sched_resident.sv dsk_sched_cluster.sv dsk_sched.sv fv_sched.sv --top fv_sched
second: read_slang -D FORMAL -D FV_PROGRESS -D FV_BOUND_ONLY -D FV_SECOND dsk_pkg.sv dsk_arb_fixed.sv dsk_arb_rr.sv dsk_fifo.sv dsk_fifo_ram.sv dsk_ram_1r1w.sv dsk_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dsk_sched_keys.sv dsk_sched_banks.sv dsk_sched_index.sv dsk_sched_open.sv dsk_sched_resident.sv dsk_sched_cluster.sv dsk_sched.sv fv_sched.sv --top fv_sched
cover: read_slang -D FORMAL -D FV_PROGRESS -D FV_SHORT -D FV_ONE_WINDOW dsk_pkg.sv dsk_arb_fixed.sv dsk_arb_rr.sv dsk_fifo.sv dsk_fifo_ram.sv dsk_ram_1r1w.sv dsk_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dsk_sched_keys.sv dsk_sched_banks.sv dsk_sched_index.sv dsk_sched_open.sv dsk_sched_resident.sv dsk_sched_cluster.sv dsk_sched.sv fv_sched.sv --top fv_sched
reach: read_slang -D FORMAL -D FV_REACH -D FV_SHORT -D FV_ONE_WINDOW dsk_pkg.sv dsk_arb_fixed.sv dsk_arb_rr.sv dsk_fifo.sv dsk_fifo_ram.sv dsk_ram_1r1w.sv dsk_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dsk_sched_keys.sv dsk_sched_banks.sv dsk_sched_index.sv dsk_sched_open.sv dsk_sched_resident.sv dsk_sched_cluster.sv dsk_sched.sv fv_sched.sv --top fv_sched
bound_reach: read_slang -D FORMAL -D FV_PROGRESS -D FV_LIMIT_REACH -D FV_SHORT -D FV_ONE_WINDOW dsk_pkg.sv dsk_arb_fixed.sv dsk_arb_rr.sv dsk_fifo.sv dsk_fifo_ram.sv dsk_ram_1r1w.sv dsk_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dsk_sched_keys.sv dsk_sched_banks.sv dsk_sched_index.sv dsk_sched_open.sv dsk_sched_resident.sv dsk_sched_cluster.sv dsk_sched.sv fv_sched.sv --top fv_sched
second_reach: read_slang -D FORMAL -D FV_PROGRESS -D FV_SECOND -D FV_LIMIT_REACH -D FV_SECOND_REACH -D FV_SHORT -D FV_TWO_WINDOWS dsk_pkg.sv dsk_arb_fixed.sv dsk_arb_rr.sv dsk_fifo.sv dsk_fifo_ram.sv dsk_ram_1r1w.sv dsk_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dsk_sched_keys.sv dsk_sched_banks.sv dsk_sched_index.sv dsk_sched_open.sv dsk_sched_resident.sv dsk_sched_cluster.sv dsk_sched.sv fv_sched.sv --top fv_sched
prep -top fv_sched
once: flatten
once: memory_map
once: opt -fast
once: techmap
once: opt -fast
once: setundef -anyseq
bound: flatten
bound: memory_map
bound: opt -fast
bound: techmap
bound: opt -fast
bound: setundef -anyseq
second: flatten
second: memory_map
second: opt -fast
second: techmap
second: opt -fast
second: setundef -anyseq

[files]
rtl/pkg/dsk_pkg.sv
rtl/common/dsk_arb_fixed.sv
rtl/common/dsk_arb_rr.sv
rtl/common/dsk_fifo.sv
rtl/common/dsk_fifo_ram.sv
rtl/common/dsk_ram_1r1w.sv
rtl/common/dsk_ram_1r1w_macro.sv
rtl/common/fakeregfile_128x64.sv
rtl/common/fakeregfile_64x64.sv
rtl/common/fakeregfile_32x46.sv
rtl/sched/dsk_sched_keys.sv
rtl/sched/dsk_sched_banks.sv
rtl/sched/dsk_sched_index.sv
rtl/sched/dsk_sched_open.sv
rtl/sched/dsk_sched_resident.sv
rtl/sched/dsk_sched_cluster.sv
rtl/sched/dsk_sched.sv
formal/sched/fv_sched.sv
