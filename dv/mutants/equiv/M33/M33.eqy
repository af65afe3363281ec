# =============================================================================
# M33.eqy : partitioner seed sequencer against mutant M33
# =============================================================================
# Run by make equiv-M33 from a folder that holds rtl/ and the mutated copy
# in mutant/. dsk_part_seed has no submodules. The proof covers it alone at
# its product parameters (eight clusters, 2,048 nonzeros), so i_stop,
# i_walk_busy and the cluster state are free inputs.

[options]

[gold]
read_slang -DSYNTHESIS rtl/pkg/dsk_pkg.sv rtl/part/dsk_part_seed.sv --top dsk_part_seed
prep -top dsk_part_seed

[gate]
read_slang -DSYNTHESIS rtl/pkg/dsk_pkg.sv mutant/rtl/part/dsk_part_seed.sv --top dsk_part_seed
prep -top dsk_part_seed

[strategy sat]
use sat
depth 5
