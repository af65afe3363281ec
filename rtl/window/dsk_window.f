rtl/window/dsk_window_pkg.sv
rtl/window/dsk_window_table.sv
rtl/window/dsk_window_store.sv
rtl/window/dsk_window.sv
