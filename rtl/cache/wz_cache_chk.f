rtl/cache/wz_depth_cache_chk.sv
