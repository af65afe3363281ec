rtl/part/dsk_part_pkg.sv
rtl/part/dsk_part_fill.sv
rtl/part/dsk_part_scatter.sv
rtl/part/dsk_part_build.sv
rtl/part/dsk_part_tables.sv
rtl/part/dsk_part_hist.sv
rtl/part/dsk_part_gain.sv
rtl/part/dsk_part_pass.sv
rtl/part/dsk_part_out.sv
rtl/part/dsk_part_seed.sv
rtl/part/dsk_part_intake.sv
rtl/part/dsk_part_state.sv
rtl/part/dsk_part_stop.sv
rtl/part/dsk_part.sv
