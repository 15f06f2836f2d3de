rtl/hiz/wz_hiz_chk.sv
rtl/hiz/wz_hiz_pipe_chk.sv
rtl/hiz/wz_hiz_lost_chk.sv
rtl/hiz/wz_hiz_pend_chk.sv
