rtl/common/wz_fifo_chk.sv
