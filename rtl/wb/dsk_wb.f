rtl/wb/dsk_wb_fadd.sv
rtl/wb/dsk_wb_addr.sv
rtl/wb/dsk_wb_order.sv
rtl/wb/dsk_wb.sv
