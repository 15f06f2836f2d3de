rtl/ctrl/wz_control_chk.sv
