// =============================================================================
// wz_codec_enc_chk.sv : Encoder read side assertions
// =============================================================================

module wz_codec_enc_chk
  import wz_codec_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  scan_read,
    input logic                  raw_read,
    input logic [ENC_SLOT_W-1:0] scan_slot_q,
    input logic [ENC_SLOT_W-1:0] raw_slot,
    input logic [ ENC_SLOTS-1:0] slot_full,
    input logic [           1:0] set_ready_q,
    input logic [           1:0] set_scanned_q
);

  // Sampling the reset in properties is intended, not a second reset domain
  /* verilator lint_off SYNCASYNCNET */

  a_read_full_slot :
  assert property (@(posedge clk) disable iff (!rst_n) scan_read |-> slot_full[scan_slot_q])
  else $error("%m: residual pass on a slot that is not full");

  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(scan_read && raw_read && scan_slot_q == raw_slot))
  else $error("%m: residual pass and raw write-back read one slot together");

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(scan_slot_q) < ENC_SLOTS && (!raw_read || 32'(raw_slot) < ENC_SLOTS))
  else $error("%m: slot index out of range");

  a_scanned_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (set_scanned_q & ~set_ready_q) == '0)
  else $error("%m: a plane set is scanned without a fit");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_codec_enc wz_codec_enc_chk u_enc_chk (.*);
