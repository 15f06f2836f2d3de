rtl/front/wz_tile_front_chk.sv
