rtl/ttab/wz_ttab_wb.sv
rtl/ttab/wz_ttab_miss.sv
rtl/ttab/wz_ttab_clear.sv
rtl/ttab/wz_tile_table.sv
