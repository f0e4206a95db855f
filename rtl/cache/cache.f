rtl/cache/ukv_cache_pkg.sv
rtl/cache/ukv_cache_entries.sv
rtl/cache/ukv_cache_copy.sv
rtl/cache/ukv_cache_out.sv
rtl/cache/ukv_cache.sv
