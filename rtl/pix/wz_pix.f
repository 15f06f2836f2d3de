rtl/pix/wz_depth_convert.sv
rtl/pix/wz_plane_eval.sv
rtl/pix/wz_shader_depth.sv
rtl/pix/wz_sample_interp.sv
rtl/pix/wz_ds_test.sv
rtl/pix/wz_sample_unpack.sv
rtl/pix/wz_sample_pack.sv
rtl/pix/wz_line_hold.sv
rtl/pix/wz_ds_pipe.sv
rtl/pix/wz_quad_split.sv
rtl/pix/wz_early_test.sv
rtl/pix/wz_late_test.sv
