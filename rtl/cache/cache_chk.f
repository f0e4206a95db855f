rtl/cache/ukv_cache_chk.sv
