# elab.ys : structural checks of the whole design
read_slang -D SYNTHESIS -f rtl/dsk_top.f --top dsk_top -G N_CLUSTERS=2 -G WINDOW_NNZ=512
hierarchy -check -top dsk_top
proc
flatten
opt_clean
# no latch of any kind
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
# no loop, undriven or multiply driven net
check -assert -noinit
