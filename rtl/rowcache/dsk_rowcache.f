rtl/rowcache/dsk_rowcache_pkg.sv
rtl/rowcache/dsk_rowcache_fetch.sv
rtl/rowcache/dsk_rowcache_port.sv
rtl/rowcache/dsk_rowcache_keys.sv
rtl/rowcache/dsk_rowcache_walk.sv
rtl/rowcache/dsk_rowcache_slots.sv
rtl/rowcache/dsk_rowcache_probe.sv
rtl/rowcache/dsk_rowcache_data.sv
rtl/rowcache/dsk_rowcache.sv
