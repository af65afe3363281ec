rtl/wb/dsk_wb_fadd.sv
rtl/wb/dsk_wb_addr.sv
rtl/wb/dsk_wb_order.sv
rtl/wb/dsk_wb_table.sv
rtl/wb/dsk_wb_buf.sv
rtl/wb/dsk_wb.sv
