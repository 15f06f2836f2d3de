rtl/mem/wz_mem_if_chk.sv
