rtl/cmd/dsk_cmd_mul.sv
rtl/cmd/dsk_cmd_decode.sv
rtl/cmd/dsk_cmd_count.sv
rtl/cmd/dsk_cmd.sv
