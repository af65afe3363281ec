# =============================================================================
# M27.eqy : accumulator write-back buffer against mutant M27
# =============================================================================
# Run by make equiv-M27 from a folder that holds rtl/ and the mutated copy
# in mutant/. dsk_acc_wbb has no submodule, so the proof covers all of its
# logic at the product parameters (4 banks, 12 write-back entries).

[options]

[gold]
read_slang -DSYNTHESIS --keep-hierarchy rtl/pkg/dsk_pkg.sv rtl/acc/dsk_acc_wbb.sv --top dsk_acc_wbb
hierarchy -top dsk_acc_wbb
prep -top dsk_acc_wbb

[gate]
read_slang -DSYNTHESIS --keep-hierarchy rtl/pkg/dsk_pkg.sv mutant/rtl/acc/dsk_acc_wbb.sv -Wno-error=index-oob --top dsk_acc_wbb
hierarchy -top dsk_acc_wbb
prep -top dsk_acc_wbb

[strategy sat]
use sat
depth 5
