# =============================================================================
# part.sby : dsk_part row ownership proof and covers
# =============================================================================

[tasks]
count
count_reach: pinned
owner
owner_reach: pinned
carry
carry_reach: pinned

[options]
count: mode bmc
count: depth 73
count_reach: mode cover
count_reach: depth 73
count_reach: skip 71
owner: mode bmc
owner: depth 79
owner_reach: mode cover
owner_reach: depth 79
owner_reach: skip 78
carry: mode bmc
carry: depth 136
carry_reach: mode cover
carry_reach: depth 136
carry_reach: skip 134
count: timeout 2700
count_reach: timeout 3600
owner: timeout 2700
owner_reach: timeout 3000
carry: timeout 3600
carry_reach: timeout 3600

[engines]
count: abc bmc3
count_reach: smtbmc yices
owner: abc bmc3
owner_reach: smtbmc yices
carry: abc bmc3
carry_reach: smtbmc yices

[script]
count: read_slang -D FORMAL -D FV_COUNT_ONLY dsk_pkg.sv dsk_fifo.sv dsk_ram_1r1w.sv dsk_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dsk_part_pkg.sv dsk_part_fill.sv dsk_part_scatter.sv dsk_part_build.sv dsk_part_tables.sv dsk_part_hist.sv dsk_part_gain.sv dsk_part_pass.sv dsk_part_out.sv dsk_part_seed.sv dsk_part_intake.sv dsk_part_state.sv dsk_part_stop.sv dsk_part.sv fv_part.sv --top fv_part
count_reach: read_slang -D FORMAL -D FV_COUNT_ONLY -D FV_SHORT -D FV_PIN -D FV_REACH dsk_pkg.sv dsk_fifo.sv dsk_ram_1r1w.sv dsk_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dsk_part_pkg.sv dsk_part_fill.sv dsk_part_scatter.sv dsk_part_build.sv dsk_part_tables.sv dsk_part_hist.sv dsk_part_gain.sv dsk_part_pass.sv dsk_part_out.sv dsk_part_seed.sv dsk_part_intake.sv dsk_part_state.sv dsk_part_stop.sv dsk_part.sv fv_part.sv --top fv_part
owner: read_slang -D FORMAL -D FV_EARLY dsk_pkg.sv dsk_fifo.sv dsk_ram_1r1w.sv dsk_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dsk_part_pkg.sv dsk_part_fill.sv dsk_part_scatter.sv dsk_part_build.sv dsk_part_tables.sv dsk_part_hist.sv dsk_part_gain.sv dsk_part_pass.sv dsk_part_out.sv dsk_part_seed.sv dsk_part_intake.sv dsk_part_state.sv dsk_part_stop.sv dsk_part.sv fv_part.sv --top fv_part
owner_reach: read_slang -D FORMAL -D FV_SHORT -D FV_PIN -D FV_PAIR dsk_pkg.sv dsk_fifo.sv dsk_ram_1r1w.sv dsk_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dsk_part_pkg.sv dsk_part_fill.sv dsk_part_scatter.sv dsk_part_build.sv dsk_part_tables.sv dsk_part_hist.sv dsk_part_gain.sv dsk_part_pass.sv dsk_part_out.sv dsk_part_seed.sv dsk_part_intake.sv dsk_part_state.sv dsk_part_stop.sv dsk_part.sv fv_part.sv --top fv_part
carry: read_slang -D FORMAL -D FV_COUNT_ONLY -D FV_SHORT -D FV_CARRY -D FV_CARRY_ONLY dsk_pkg.sv dsk_fifo.sv dsk_ram_1r1w.sv dsk_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dsk_part_pkg.sv dsk_part_fill.sv dsk_part_scatter.sv dsk_part_build.sv dsk_part_tables.sv dsk_part_hist.sv dsk_part_gain.sv dsk_part_pass.sv dsk_part_out.sv dsk_part_seed.sv dsk_part_intake.sv dsk_part_state.sv dsk_part_stop.sv dsk_part.sv fv_part.sv --top fv_part
carry_reach: read_slang -D FORMAL -D FV_SHORT -D FV_PIN -D FV_CARRY -D FV_CARRY_REACH dsk_pkg.sv dsk_fifo.sv dsk_ram_1r1w.sv dsk_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dsk_part_pkg.sv dsk_part_fill.sv dsk_part_scatter.sv dsk_part_build.sv dsk_part_tables.sv dsk_part_hist.sv dsk_part_gain.sv dsk_part_pass.sv dsk_part_out.sv dsk_part_seed.sv dsk_part_intake.sv dsk_part_state.sv dsk_part_stop.sv dsk_part.sv fv_part.sv --top fv_part
prep -top fv_part
pinned: memory_map
pinned: opt -fast
pinned: setundef -zero -init

[files]
rtl/pkg/dsk_pkg.sv
rtl/common/dsk_fifo.sv
rtl/common/dsk_ram_1r1w.sv
rtl/common/dsk_ram_1r1w_macro.sv
rtl/common/fakeregfile_128x64.sv
rtl/common/fakeregfile_64x64.sv
rtl/common/fakeregfile_32x46.sv
rtl/part/dsk_part_pkg.sv
rtl/part/dsk_part_fill.sv
rtl/part/dsk_part_scatter.sv
rtl/part/dsk_part_build.sv
rtl/part/dsk_part_tables.sv
rtl/part/dsk_part_hist.sv
rtl/part/dsk_part_gain.sv
rtl/part/dsk_part_pass.sv
rtl/part/dsk_part_out.sv
rtl/part/dsk_part_seed.sv
rtl/part/dsk_part_intake.sv
rtl/part/dsk_part_state.sv
rtl/part/dsk_part_stop.sv
rtl/part/dsk_part.sv
formal/part/fv_part.sv
