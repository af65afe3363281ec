# =============================================================================
# wb.sby : dsk_wb same-row merge order proof
# =============================================================================

[tasks]
order
cover

[options]
order: mode bmc
order: depth 16
cover: mode cover
cover: depth 34
timeout 2700

[engines]
smtbmc yices

[script]
read_slang -D FORMAL dsk_pkg.sv dsk_fifo.sv dsk_skid.sv dsk_ram_1r1w.sv dsk_wb_fadd.sv dsk_wb_addr.sv dsk_wb.sv fv_wb.sv --top fv_wb
prep -top fv_wb

[files]
rtl/pkg/dsk_pkg.sv
rtl/common/dsk_fifo.sv
rtl/common/dsk_skid.sv
rtl/common/dsk_ram_1r1w.sv
rtl/wb/dsk_wb_fadd.sv
rtl/wb/dsk_wb_addr.sv
rtl/wb/dsk_wb.sv
formal/wb/fv_wb.sv
