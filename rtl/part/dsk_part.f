rtl/part/dsk_part_argmin.sv
rtl/part/dsk_part.sv
