# =============================================================================
# M06.eqy : read streams against mutant M06
# =============================================================================
# Run by make equiv-M06 from a folder that holds rtl/ and the mutated copy
# in mutant/.

[options]

[gold]
read_slang -DSYNTHESIS rtl/pkg/dsk_pkg.sv rtl/common/dsk_arb_fixed.sv rtl/common/dsk_arb_rr.sv rtl/common/dsk_fifo.sv rtl/common/dsk_fifo_ram.sv rtl/common/dsk_freelist.sv rtl/common/dsk_ram_1r1w.sv rtl/common/dsk_ram_1rw.sv rtl/common/dsk_ram_1r1w_macro.sv rtl/common/dsk_ram_1rw_macro.sv rtl/common/fakeregfile_128x64.sv rtl/common/fakeregfile_64x64.sv rtl/common/fakeregfile_32x46.sv rtl/common/fakeram7_256x256.sv rtl/common/fakeram7_128x64.sv rtl/common/dsk_skid.sv rtl/axi/dsk_axi_pkg.sv rtl/axi/dsk_axi_rd.sv --top dsk_axi_rd
prep -top dsk_axi_rd
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS rtl/pkg/dsk_pkg.sv rtl/common/dsk_arb_fixed.sv rtl/common/dsk_arb_rr.sv rtl/common/dsk_fifo.sv rtl/common/dsk_fifo_ram.sv rtl/common/dsk_freelist.sv rtl/common/dsk_ram_1r1w.sv rtl/common/dsk_ram_1rw.sv rtl/common/dsk_ram_1r1w_macro.sv rtl/common/dsk_ram_1rw_macro.sv rtl/common/fakeregfile_128x64.sv rtl/common/fakeregfile_64x64.sv rtl/common/fakeregfile_32x46.sv rtl/common/fakeram7_256x256.sv rtl/common/fakeram7_128x64.sv rtl/common/dsk_skid.sv rtl/axi/dsk_axi_pkg.sv mutant/rtl/axi/dsk_axi_rd.sv -Wno-error=index-oob --top dsk_axi_rd
prep -top dsk_axi_rd
memory_map
opt_clean

[strategy sat]
use sat
depth 5
