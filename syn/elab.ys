# elab.ys : structural checks of the whole design
read_slang -D SYNTHESIS -f rtl/dsk_top.f --top dsk_top -G N_CLUSTERS=2 -G WINDOW_NNZ=512
hierarchy -check -top dsk_top
proc
check -assert -noinit
