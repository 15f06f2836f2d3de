rtl/common/wz_fifo_chk.sv
rtl/common/wz_id_pool_chk.sv
