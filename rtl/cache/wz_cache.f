rtl/cache/wz_dc_pkg.sv
rtl/cache/wz_dc_range_tree.sv
rtl/cache/wz_dc_tag_notify.sv
rtl/cache/wz_dc_tag_victim.sv
rtl/cache/wz_dc_tags.sv
rtl/cache/wz_dc_queues.sv
rtl/cache/wz_dc_port_merge.sv
rtl/cache/wz_dc_units.sv
rtl/cache/wz_dc_bank_arb.sv
rtl/cache/wz_dc_banks.sv
rtl/cache/wz_dc_miss.sv
rtl/cache/wz_dc_evict.sv
rtl/cache/wz_dc_report.sv
rtl/cache/wz_depth_cache.sv
