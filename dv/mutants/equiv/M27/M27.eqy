# =============================================================================
# M27.eqy : accumulator cluster against mutant M27
# =============================================================================
# Run by make equiv-M27 from a folder that holds rtl/ and the mutated copy
# in mutant/. Every submodule instance is the same source on both sides and
# is kept as a black box after elaboration, so each keeps its own ports and
# parameters. The proof covers the logic of dsk_acc_cluster alone at its
# product parameters (4 banks of 128 lines, 12 write-back entries) for
# cluster 0.

[options]

[gold]
read_slang -DSYNTHESIS --keep-hierarchy rtl/pkg/dsk_pkg.sv rtl/common/dsk_fifo.sv rtl/common/dsk_skid.sv rtl/common/dsk_ram_1rw.sv rtl/common/dsk_ram_1rw_macro.sv rtl/common/fakeram7_256x256.sv rtl/common/fakeram7_128x64.sv rtl/acc/dsk_acc_cluster.sv --top dsk_acc_cluster
hierarchy -top dsk_acc_cluster
blackbox *$*
hierarchy -top dsk_acc_cluster
prep -top dsk_acc_cluster

[gate]
read_slang -DSYNTHESIS --keep-hierarchy rtl/pkg/dsk_pkg.sv rtl/common/dsk_fifo.sv rtl/common/dsk_skid.sv rtl/common/dsk_ram_1rw.sv rtl/common/dsk_ram_1rw_macro.sv rtl/common/fakeram7_256x256.sv rtl/common/fakeram7_128x64.sv mutant/rtl/acc/dsk_acc_cluster.sv -Wno-error=index-oob --top dsk_acc_cluster
hierarchy -top dsk_acc_cluster
blackbox *$*
hierarchy -top dsk_acc_cluster
prep -top dsk_acc_cluster

[strategy sat]
use sat
depth 5
