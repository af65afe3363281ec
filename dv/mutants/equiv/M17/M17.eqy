# =============================================================================
# M17.eqy : schedule cluster walk against mutant M17
# =============================================================================
# Run from the repository root after scripts/mutants.py has applied M17 to
# build/mutants/M17.

[options]

[gold]
read_slang -DSYNTHESIS rtl/pkg/dsk_pkg.sv rtl/common/dsk_arb_fixed.sv rtl/common/dsk_arb_rr.sv rtl/common/dsk_fifo.sv rtl/common/dsk_fifo_ram.sv rtl/common/dsk_freelist.sv rtl/common/dsk_ram_1r1w.sv rtl/common/dsk_ram_1rw.sv rtl/common/dsk_ram_1r1w_macro.sv rtl/common/dsk_ram_1rw_macro.sv rtl/common/fakeregfile_128x64.sv rtl/common/fakeregfile_64x64.sv rtl/common/fakeregfile_32x46.sv rtl/common/fakeram7_256x256.sv rtl/common/fakeram7_128x64.sv rtl/common/dsk_skid.sv rtl/sched/dsk_sched_index.sv rtl/sched/dsk_sched_resident.sv rtl/sched/dsk_sched_cluster.sv --top dsk_sched_cluster
prep -top dsk_sched_cluster
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS rtl/pkg/dsk_pkg.sv rtl/common/dsk_arb_fixed.sv rtl/common/dsk_arb_rr.sv rtl/common/dsk_fifo.sv rtl/common/dsk_fifo_ram.sv rtl/common/dsk_freelist.sv rtl/common/dsk_ram_1r1w.sv rtl/common/dsk_ram_1rw.sv rtl/common/dsk_ram_1r1w_macro.sv rtl/common/dsk_ram_1rw_macro.sv rtl/common/fakeregfile_128x64.sv rtl/common/fakeregfile_64x64.sv rtl/common/fakeregfile_32x46.sv rtl/common/fakeram7_256x256.sv rtl/common/fakeram7_128x64.sv rtl/common/dsk_skid.sv rtl/sched/dsk_sched_index.sv rtl/sched/dsk_sched_resident.sv build/mutants/M17/rtl/sched/dsk_sched_cluster.sv -Wno-error=index-oob --top dsk_sched_cluster
prep -top dsk_sched_cluster
memory_map
opt_clean

[strategy sat]
use sat
depth 5
