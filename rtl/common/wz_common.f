rtl/common/wz_ram_pkg.sv
rtl/common/wz_secded_pkg.sv
rtl/common/wz_parity.sv
rtl/common/wz_secded_enc.sv
rtl/common/wz_secded_dec.sv
rtl/common/wz_secded_words_enc.sv
rtl/common/wz_secded_words_dec.sv
rtl/common/wz_ram_sp.sv
rtl/common/wz_ram_1r1w.sv
rtl/common/wz_ram_dup.sv
rtl/common/wz_vote_reg.sv
rtl/common/wz_fifo.sv
rtl/common/wz_fifo_ram.sv
rtl/common/wz_fifo_ram_ecc.sv
rtl/common/wz_sync_reset.sv
rtl/common/wz_clock_gate.sv
rtl/common/wz_id_pool.sv
rtl/common/wz_line_wb.sv
