rtl/pix/wz_quad_split_chk.sv
rtl/pix/wz_ds_pipe_chk.sv
rtl/pix/wz_early_test_chk.sv
rtl/pix/wz_late_test_chk.sv
rtl/pix/wz_line_hold_chk.sv
