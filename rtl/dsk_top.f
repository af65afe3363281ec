rtl/pkg/dsk_pkg.sv
rtl/common/dsk_fifo.sv
rtl/common/dsk_fifo_ram.sv
rtl/common/dsk_skid.sv
rtl/common/dsk_arb_rr.sv
rtl/common/dsk_arb_fixed.sv
rtl/common/dsk_freelist.sv
rtl/common/dsk_ram_1rw.sv
rtl/common/dsk_ram_1r1w.sv
rtl/cmd/dsk_cmd.sv
rtl/axi/dsk_axi.sv
rtl/coord/dsk_coord.sv
rtl/window/dsk_window.sv
rtl/part/dsk_part.sv
rtl/sched/dsk_sched.sv
rtl/rowcache/dsk_rowcache.sv
rtl/pe/dsk_pe.sv
rtl/acc/dsk_acc.sv
rtl/wb/dsk_wb.sv
rtl/top/dsk_top.sv
