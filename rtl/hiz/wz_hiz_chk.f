rtl/hiz/wz_hiz_chk.sv
