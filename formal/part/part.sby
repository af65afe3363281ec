# =============================================================================
# part.sby : dsk_part row ownership proof
# =============================================================================

[tasks]
owner
cover

[options]
owner: mode bmc
owner: depth 30
cover: mode cover
cover: depth 30
timeout 2700

[engines]
smtbmc yices

[script]
read_slang -D FORMAL dsk_pkg.sv dsk_fifo.sv dsk_ram_1r1w.sv dsk_part_argmin.sv dsk_part.sv fv_part.sv --top fv_part
prep -top fv_part

[files]
rtl/pkg/dsk_pkg.sv
rtl/common/dsk_fifo.sv
rtl/common/dsk_ram_1r1w.sv
rtl/part/dsk_part_argmin.sv
rtl/part/dsk_part.sv
formal/part/fv_part.sv
