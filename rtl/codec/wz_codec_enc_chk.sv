// =============================================================================
// wz_codec_enc_chk.sv : Encoder read side assertions
// =============================================================================

module wz_codec_enc_chk (
    input logic clk,
    input logic rst_n,
    input logic buf_read,
    input logic slot_full,
    input logic advance
);

  // Sampling the reset in properties is intended, not a second reset domain
  /* verilator lint_off SYNCASYNCNET */

  a_read_full_slot :
  assert property (@(posedge clk) disable iff (!rst_n) buf_read |-> slot_full)
  else $error("%m: buffer read of a slot that is not full");

  a_read_advances :
  assert property (@(posedge clk) disable iff (!rst_n) buf_read |-> advance)
  else $error("%m: buffer read while the pipeline stalls");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_codec_enc wz_codec_enc_chk u_enc_chk (.*);
