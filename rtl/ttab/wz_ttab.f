rtl/ttab/wz_ttab_pkg.sv
rtl/ttab/wz_ttab_wb.sv
rtl/ttab/wz_ttab_miss.sv
rtl/ttab/wz_ttab_clear.sv
rtl/ttab/wz_ttab_raw.sv
rtl/ttab/wz_ttab_input.sv
rtl/ttab/wz_ttab_park.sv
rtl/ttab/wz_ttab_tags.sv
rtl/ttab/wz_ttab_lines.sv
rtl/ttab/wz_ttab_access.sv
rtl/ttab/wz_ttab_walk.sv
rtl/ttab/wz_ttab_wr_port.sv
rtl/ttab/wz_ttab_fault.sv
rtl/ttab/wz_ttab_write.sv
rtl/ttab/wz_tile_table.sv
