# =============================================================================
# M27.eqy : accumulator cluster against mutant M27
# =============================================================================
# Run from the repository root after scripts/mutants.py has applied M27 to
# build/mutants/M27. The bank RAM wrapper is the same module on both sides
# and is kept as a black box.

[options]

[gold]
read_slang -DSYNTHESIS --blackboxed-module dsk_ram_1rw rtl/pkg/dsk_pkg.sv rtl/common/dsk_fifo.sv rtl/common/dsk_ram_1rw.sv rtl/common/dsk_ram_1rw_macro.sv rtl/common/fakeram7_256x256.sv rtl/common/fakeram7_128x64.sv rtl/common/dsk_skid.sv rtl/acc/dsk_acc_cluster.sv --top dsk_acc_cluster
prep -top dsk_acc_cluster

[gate]
read_slang -DSYNTHESIS --blackboxed-module dsk_ram_1rw rtl/pkg/dsk_pkg.sv rtl/common/dsk_fifo.sv rtl/common/dsk_ram_1rw.sv rtl/common/dsk_ram_1rw_macro.sv rtl/common/fakeram7_256x256.sv rtl/common/fakeram7_128x64.sv rtl/common/dsk_skid.sv build/mutants/M27/rtl/acc/dsk_acc_cluster.sv -Wno-error=index-oob --top dsk_acc_cluster
prep -top dsk_acc_cluster

[strategy sat]
use sat
depth 5
