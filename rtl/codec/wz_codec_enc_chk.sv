// =============================================================================
// wz_codec_enc_chk.sv : Encoder read side assertions
// =============================================================================

module wz_codec_enc_chk (
    input logic clk,
    input logic rst_n,
    input logic scan_read,
    input logic raw_read,
    input logic slot_full
);

  // Sampling the reset in properties is intended, not a second reset domain
  /* verilator lint_off SYNCASYNCNET */

  a_read_full_slot :
  assert property (@(posedge clk) disable iff (!rst_n) scan_read |-> slot_full)
  else $error("%m: residual pass on a slot that is not full");

  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(scan_read && raw_read))
  else $error("%m: residual pass and raw write-back read the buffer together");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_codec_enc wz_codec_enc_chk u_enc_chk (.*);
