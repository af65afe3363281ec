# =============================================================================
# wb.sby : dsk_wb same-row merge order proof
# =============================================================================

[tasks]
order
mem
mem_reach
latency
latency_reach
cover

[options]
order: mode bmc
order: depth 33
mem: mode bmc
mem: depth 26
mem_reach: mode cover
mem_reach: depth 26
latency: mode bmc
latency: depth 33
latency_reach: mode cover
latency_reach: depth 33
cover: mode cover
cover: depth 34
timeout 2700

[engines]
order: smtbmc yices
mem: smtbmc yices
mem_reach: smtbmc yices
latency: smtbmc yices
latency_reach: smtbmc yices
cover: smtbmc yices

[script]
order: read_slang -D FORMAL -D FV_WRITE_LATE dsk_pkg.sv dsk_fifo.sv dsk_skid.sv dsk_ram_1r1w.sv dsk_wb_fadd.sv dsk_wb_addr.sv dsk_wb_order.sv dsk_wb_table.sv dsk_wb_buf.sv dsk_wb.sv fv_wb.sv --top fv_wb
mem: read_slang -D FORMAL dsk_pkg.sv dsk_fifo.sv dsk_skid.sv dsk_ram_1r1w.sv dsk_wb_fadd.sv dsk_wb_addr.sv dsk_wb_order.sv dsk_wb_table.sv dsk_wb_buf.sv dsk_wb.sv fv_wb.sv --top fv_wb
mem_reach: read_slang -D FORMAL -D FV_MEM_REACH dsk_pkg.sv dsk_fifo.sv dsk_skid.sv dsk_ram_1r1w.sv dsk_wb_fadd.sv dsk_wb_addr.sv dsk_wb_order.sv dsk_wb_table.sv dsk_wb_buf.sv dsk_wb.sv fv_wb.sv --top fv_wb
latency: read_slang -D FORMAL -D FV_LATENCY dsk_pkg.sv dsk_fifo.sv dsk_skid.sv dsk_ram_1r1w.sv dsk_wb_fadd.sv dsk_wb_addr.sv dsk_wb_order.sv dsk_wb_table.sv dsk_wb_buf.sv dsk_wb.sv fv_wb.sv --top fv_wb
latency_reach: read_slang -D FORMAL -D FV_LATENCY -D FV_MEM_REACH dsk_pkg.sv dsk_fifo.sv dsk_skid.sv dsk_ram_1r1w.sv dsk_wb_fadd.sv dsk_wb_addr.sv dsk_wb_order.sv dsk_wb_table.sv dsk_wb_buf.sv dsk_wb.sv fv_wb.sv --top fv_wb
cover: read_slang -D FORMAL -D FV_DIRECTED dsk_pkg.sv dsk_fifo.sv dsk_skid.sv dsk_ram_1r1w.sv dsk_wb_fadd.sv dsk_wb_addr.sv dsk_wb_order.sv dsk_wb_table.sv dsk_wb_buf.sv dsk_wb.sv fv_wb.sv --top fv_wb
prep -top fv_wb
# Map to single-bit cells so that the data lanes that no property reads
# are removed. The solver then sees lane 0 of the merge buffer only.
flatten
memory_map
opt -fast
techmap
opt -fast
opt_clean

[files]
rtl/pkg/dsk_pkg.sv
rtl/common/dsk_fifo.sv
rtl/common/dsk_skid.sv
rtl/common/dsk_ram_1r1w.sv
rtl/wb/dsk_wb_fadd.sv
rtl/wb/dsk_wb_addr.sv
rtl/wb/dsk_wb_order.sv
rtl/wb/dsk_wb_table.sv
rtl/wb/dsk_wb_buf.sv
rtl/wb/dsk_wb.sv
formal/wb/fv_wb.sv
