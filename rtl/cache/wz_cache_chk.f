rtl/cache/wz_depth_cache_chk.sv
rtl/cache/wz_dc_tags_chk.sv
rtl/cache/wz_dc_report_chk.sv
rtl/cache/wz_dc_tag_victim_chk.sv
