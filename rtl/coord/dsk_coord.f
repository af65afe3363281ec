rtl/coord/dsk_coord_stream.sv
rtl/coord/dsk_coord_mul.sv
rtl/coord/dsk_coord_sum.sv
rtl/coord/dsk_coord.sv
