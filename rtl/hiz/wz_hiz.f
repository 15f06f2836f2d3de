rtl/hiz/wz_hiz_pkg.sv
rtl/hiz/wz_hiz_rules.sv
rtl/hiz/wz_hiz_pend.sv
rtl/hiz/wz_hiz_pipe.sv
rtl/hiz/wz_hiz_mem.sv
rtl/hiz/wz_hiz_notes.sv
rtl/hiz/wz_hiz_walk.sv
rtl/hiz/wz_hiz_mark_queue.sv
rtl/hiz/wz_hiz_lost.sv
rtl/hiz/wz_hiz_lookup.sv
rtl/hiz/wz_hiz.sv
