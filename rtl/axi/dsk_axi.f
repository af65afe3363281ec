rtl/axi/dsk_axi_pkg.sv
rtl/axi/dsk_axi_wbuf.sv
rtl/axi/dsk_axi_rd.sv
rtl/axi/dsk_axi_wr.sv
rtl/axi/dsk_axi.sv
