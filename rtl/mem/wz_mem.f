rtl/mem/wz_mem_addr.sv
rtl/mem/wz_mem_arb.sv
rtl/mem/wz_mem_rd.sv
rtl/mem/wz_mem_wbuf.sv
rtl/mem/wz_mem_wr.sv
rtl/mem/wz_mem_if.sv
