# =============================================================================
# M17.eqy : schedule cluster against mutant M17
# =============================================================================
# Run by make equiv-M17 from a folder that holds rtl/ and the mutated copy
# in mutant/. Every submodule instance is the same source on both sides and
# is kept as a black box after elaboration, so each keeps its own ports and
# parameters. The proof covers the logic of dsk_sched_cluster alone at its
# product parameters (eight clusters, 2,048 nonzeros, 512 lines, 8 open rows).

[options]

[gold]
read_slang -DSYNTHESIS --keep-hierarchy rtl/pkg/dsk_pkg.sv rtl/common/dsk_arb_fixed.sv rtl/common/dsk_arb_rr.sv rtl/common/dsk_fifo.sv rtl/common/dsk_fifo_ram.sv rtl/common/dsk_ram_1r1w.sv rtl/common/dsk_ram_1r1w_macro.sv rtl/common/fakeregfile_128x64.sv rtl/common/fakeregfile_64x64.sv rtl/common/fakeregfile_32x46.sv rtl/sched/dsk_sched_banks.sv rtl/sched/dsk_sched_index.sv rtl/sched/dsk_sched_open.sv rtl/sched/dsk_sched_resident.sv rtl/sched/dsk_sched_cluster.sv --top dsk_sched_cluster
hierarchy -top dsk_sched_cluster
blackbox *$*
hierarchy -top dsk_sched_cluster
prep -top dsk_sched_cluster

[gate]
read_slang -DSYNTHESIS --keep-hierarchy rtl/pkg/dsk_pkg.sv rtl/common/dsk_arb_fixed.sv rtl/common/dsk_arb_rr.sv rtl/common/dsk_fifo.sv rtl/common/dsk_fifo_ram.sv rtl/common/dsk_ram_1r1w.sv rtl/common/dsk_ram_1r1w_macro.sv rtl/common/fakeregfile_128x64.sv rtl/common/fakeregfile_64x64.sv rtl/common/fakeregfile_32x46.sv rtl/sched/dsk_sched_banks.sv rtl/sched/dsk_sched_index.sv rtl/sched/dsk_sched_open.sv rtl/sched/dsk_sched_resident.sv mutant/rtl/sched/dsk_sched_cluster.sv -Wno-error=index-oob --top dsk_sched_cluster
hierarchy -top dsk_sched_cluster
blackbox *$*
hierarchy -top dsk_sched_cluster
prep -top dsk_sched_cluster

[strategy sat]
use sat
depth 5
