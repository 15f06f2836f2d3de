rtl/ttab/wz_tile_table_chk.sv
