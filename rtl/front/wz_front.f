rtl/front/wz_tile_range.sv
rtl/front/wz_test_mode.sv
rtl/front/wz_packet_store.sv
rtl/front/wz_front_commit.sv
rtl/front/wz_tile_front.sv
