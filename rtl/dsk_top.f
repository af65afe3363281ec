rtl/pkg/dsk_pkg.sv
rtl/common/dsk_fifo.sv
rtl/common/dsk_fifo_ram.sv
rtl/common/dsk_skid.sv
rtl/common/dsk_arb_rr.sv
rtl/common/dsk_arb_fixed.sv
rtl/common/dsk_freelist.sv
rtl/common/dsk_ram_1rw.sv
rtl/common/fakeram7_256x256.sv
rtl/common/fakeram7_128x64.sv
rtl/common/fakeregfile_128x64.sv
rtl/common/fakeregfile_64x64.sv
rtl/common/fakeregfile_32x46.sv
rtl/common/dsk_ram_1rw_macro.sv
rtl/common/dsk_ram_1r1w_macro.sv
rtl/common/dsk_ram_1r1w.sv
rtl/cmd/dsk_cmd_mul.sv
rtl/cmd/dsk_cmd_decode.sv
rtl/cmd/dsk_cmd_count.sv
rtl/cmd/dsk_cmd.sv
rtl/axi/dsk_axi_pkg.sv
rtl/axi/dsk_axi_wbuf.sv
rtl/axi/dsk_axi_rd.sv
rtl/axi/dsk_axi_wr.sv
rtl/axi/dsk_axi.sv
rtl/coord/dsk_coord_stream.sv
rtl/coord/dsk_coord_mul.sv
rtl/coord/dsk_coord_sum.sv
rtl/coord/dsk_coord.sv
rtl/window/dsk_window_pkg.sv
rtl/window/dsk_window_table.sv
rtl/window/dsk_window_store.sv
rtl/window/dsk_window.sv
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
rtl/sched/dsk_sched_keys.sv
rtl/sched/dsk_sched_banks.sv
rtl/sched/dsk_sched_index.sv
rtl/sched/dsk_sched_open.sv
rtl/sched/dsk_sched_resident.sv
rtl/sched/dsk_sched_cluster.sv
rtl/sched/dsk_sched.sv
rtl/rowcache/dsk_rowcache_pkg.sv
rtl/rowcache/dsk_rowcache_fetch.sv
rtl/rowcache/dsk_rowcache_port.sv
rtl/rowcache/dsk_rowcache_keys.sv
rtl/rowcache/dsk_rowcache_walk.sv
rtl/rowcache/dsk_rowcache_slots.sv
rtl/rowcache/dsk_rowcache_probe.sv
rtl/rowcache/dsk_rowcache_data.sv
rtl/rowcache/dsk_rowcache.sv
rtl/pe/dsk_pe_pkg.sv
rtl/pe/dsk_pe_lane_add.sv
rtl/pe/dsk_pe_lane.sv
rtl/pe/dsk_pe_park.sv
rtl/pe/dsk_pe_cluster.sv
rtl/pe/dsk_pe.sv
rtl/acc/dsk_acc_wbb.sv
rtl/acc/dsk_acc_cluster.sv
rtl/acc/dsk_acc.sv
rtl/wb/dsk_wb_fadd.sv
rtl/wb/dsk_wb_addr.sv
rtl/wb/dsk_wb_order.sv
rtl/wb/dsk_wb_table.sv
rtl/wb/dsk_wb_buf.sv
rtl/wb/dsk_wb.sv
rtl/top/dsk_top.sv
