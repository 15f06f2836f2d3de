rtl/ctrl/wz_apb_staging.sv
rtl/ctrl/wz_apb_regs.sv
rtl/ctrl/wz_fault_fifo.sv
rtl/ctrl/wz_control.sv
