# =============================================================================
# part.sby : dsk_part row ownership proof
# =============================================================================

[tasks]
owner
cover

[options]
owner: mode bmc
owner: depth 24
cover: mode cover
cover: depth 45
timeout 2700

[engines]
smtbmc yices

[script]
read_slang -D FORMAL dsk_pkg.sv dsk_fifo.sv dsk_ram_1r1w.sv dsk_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dsk_part_pkg.sv dsk_part_fill.sv dsk_part_scatter.sv dsk_part_build.sv dsk_part_tables.sv dsk_part_hist.sv dsk_part_gain.sv dsk_part_pass.sv dsk_part_out.sv dsk_part.sv fv_part.sv --top fv_part
prep -top fv_part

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
rtl/part/dsk_part.sv
formal/part/fv_part.sv
