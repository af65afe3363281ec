# =============================================================================
# coord.sby : dsk_coord value stream idle proof
# =============================================================================

[tasks]
idle
cover

[options]
idle: mode prove
cover: mode cover
cover: depth 24
timeout 1800

[engines]
idle: abc pdr
cover: btor btormc

[script]
read_slang -D FORMAL dsk_pkg.sv dsk_fifo.sv dsk_ram_1r1w.sv dsk_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dsk_coord_stream.sv fv_coord.sv --top fv_coord
prep -top fv_coord

[files]
rtl/pkg/dsk_pkg.sv
rtl/common/dsk_fifo.sv
rtl/common/dsk_ram_1r1w.sv
rtl/common/dsk_ram_1r1w_macro.sv
rtl/common/fakeregfile_128x64.sv
rtl/common/fakeregfile_64x64.sv
rtl/common/fakeregfile_32x46.sv
rtl/coord/dsk_coord_stream.sv
formal/coord/fv_coord.sv
