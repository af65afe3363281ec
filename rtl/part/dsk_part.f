rtl/part/dsk_part_argmin.sv
rtl/part/dsk_part_bank2.sv
rtl/part/dsk_part_gain.sv
rtl/part/dsk_part_raddr.sv
rtl/part/dsk_part_walk.sv
rtl/part/dsk_part_seed.sv
rtl/part/dsk_part_left.sv
rtl/part/dsk_part_refine.sv
rtl/part/dsk_part_engine.sv
rtl/part/dsk_part.sv
