rtl/pe/dsk_pe_pkg.sv
rtl/pe/dsk_pe_lane_add.sv
rtl/pe/dsk_pe_lane.sv
rtl/pe/dsk_pe_park.sv
rtl/pe/dsk_pe_cluster.sv
rtl/pe/dsk_pe.sv
