# =============================================================================
# axi.sby : dsk_axi handshake and reset proofs
# =============================================================================

[tasks]
read
write
reset
cover
read_reach
write_reach
reset_reach

[options]
read: mode bmc
read: depth 16
write: mode bmc
write: depth 13
reset: mode bmc
reset: depth 4
cover: mode cover
cover: depth 16
read_reach: mode cover
read_reach: depth 16
write_reach: mode cover
write_reach: depth 13
reset_reach: mode cover
reset_reach: depth 4
timeout 2700

[engines]
smtbmc yices

[script]
read: read_slang -D FORMAL -D FV_READ dsk_pkg.sv dsk_arb_fixed.sv dsk_arb_rr.sv dsk_fifo.sv dsk_fifo_ram.sv dsk_freelist.sv dsk_ram_1r1w.sv dsk_ram_1rw.sv dsk_ram_1r1w_macro.sv dsk_ram_1rw_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv fakeram7_256x256.sv fakeram7_128x64.sv dsk_skid.sv dsk_axi_pkg.sv dsk_axi_wbuf.sv dsk_axi_rd.sv dsk_axi_wr.sv dsk_axi.sv fv_axi.sv --top fv_axi
write: read_slang -D FORMAL -D FV_WRITE dsk_pkg.sv dsk_arb_fixed.sv dsk_arb_rr.sv dsk_fifo.sv dsk_fifo_ram.sv dsk_freelist.sv dsk_ram_1r1w.sv dsk_ram_1rw.sv dsk_ram_1r1w_macro.sv dsk_ram_1rw_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv fakeram7_256x256.sv fakeram7_128x64.sv dsk_skid.sv dsk_axi_pkg.sv dsk_axi_wbuf.sv dsk_axi_rd.sv dsk_axi_wr.sv dsk_axi.sv fv_axi.sv --top fv_axi
reset: read_slang -D FORMAL -D FV_RESET_ANY dsk_pkg.sv dsk_arb_fixed.sv dsk_arb_rr.sv dsk_fifo.sv dsk_fifo_ram.sv dsk_freelist.sv dsk_ram_1r1w.sv dsk_ram_1rw.sv dsk_ram_1r1w_macro.sv dsk_ram_1rw_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv fakeram7_256x256.sv fakeram7_128x64.sv dsk_skid.sv dsk_axi_pkg.sv dsk_axi_wbuf.sv dsk_axi_rd.sv dsk_axi_wr.sv dsk_axi.sv fv_axi.sv --top fv_axi
cover: read_slang -D FORMAL dsk_pkg.sv dsk_arb_fixed.sv dsk_arb_rr.sv dsk_fifo.sv dsk_fifo_ram.sv dsk_freelist.sv dsk_ram_1r1w.sv dsk_ram_1rw.sv dsk_ram_1r1w_macro.sv dsk_ram_1rw_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv fakeram7_256x256.sv fakeram7_128x64.sv dsk_skid.sv dsk_axi_pkg.sv dsk_axi_wbuf.sv dsk_axi_rd.sv dsk_axi_wr.sv dsk_axi.sv fv_axi.sv --top fv_axi
read_reach: read_slang -D FORMAL -D FV_READ -D FV_REACH_READ dsk_pkg.sv dsk_arb_fixed.sv dsk_arb_rr.sv dsk_fifo.sv dsk_fifo_ram.sv dsk_freelist.sv dsk_ram_1r1w.sv dsk_ram_1rw.sv dsk_ram_1r1w_macro.sv dsk_ram_1rw_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv fakeram7_256x256.sv fakeram7_128x64.sv dsk_skid.sv dsk_axi_pkg.sv dsk_axi_wbuf.sv dsk_axi_rd.sv dsk_axi_wr.sv dsk_axi.sv fv_axi.sv --top fv_axi
write_reach: read_slang -D FORMAL -D FV_WRITE -D FV_REACH_WRITE dsk_pkg.sv dsk_arb_fixed.sv dsk_arb_rr.sv dsk_fifo.sv dsk_fifo_ram.sv dsk_freelist.sv dsk_ram_1r1w.sv dsk_ram_1rw.sv dsk_ram_1r1w_macro.sv dsk_ram_1rw_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv fakeram7_256x256.sv fakeram7_128x64.sv dsk_skid.sv dsk_axi_pkg.sv dsk_axi_wbuf.sv dsk_axi_rd.sv dsk_axi_wr.sv dsk_axi.sv fv_axi.sv --top fv_axi
reset_reach: read_slang -D FORMAL -D FV_RESET_ANY -D FV_REACH_RESET dsk_pkg.sv dsk_arb_fixed.sv dsk_arb_rr.sv dsk_fifo.sv dsk_fifo_ram.sv dsk_freelist.sv dsk_ram_1r1w.sv dsk_ram_1rw.sv dsk_ram_1r1w_macro.sv dsk_ram_1rw_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv fakeram7_256x256.sv fakeram7_128x64.sv dsk_skid.sv dsk_axi_pkg.sv dsk_axi_wbuf.sv dsk_axi_rd.sv dsk_axi_wr.sv dsk_axi.sv fv_axi.sv --top fv_axi
prep -top fv_axi

[files]
rtl/pkg/dsk_pkg.sv
rtl/common/dsk_arb_fixed.sv
rtl/common/dsk_arb_rr.sv
rtl/common/dsk_fifo.sv
rtl/common/dsk_fifo_ram.sv
rtl/common/dsk_freelist.sv
rtl/common/dsk_ram_1r1w.sv
rtl/common/dsk_ram_1rw.sv
rtl/common/dsk_ram_1r1w_macro.sv
rtl/common/dsk_ram_1rw_macro.sv
rtl/common/fakeregfile_128x64.sv
rtl/common/fakeregfile_64x64.sv
rtl/common/fakeregfile_32x46.sv
rtl/common/fakeram7_256x256.sv
rtl/common/fakeram7_128x64.sv
rtl/common/dsk_skid.sv
rtl/axi/dsk_axi_pkg.sv
rtl/axi/dsk_axi_wbuf.sv
rtl/axi/dsk_axi_rd.sv
rtl/axi/dsk_axi_wr.sv
rtl/axi/dsk_axi.sv
formal/axi/fv_axi.sv
