// =============================================================================
// wz_codec_enc_chk.sv : Encoder read side assertions
// =============================================================================

module wz_codec_enc_chk
  import wz_codec_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   scan_read,
    input logic                   scan_start,
    input logic                   raw_read,
    input logic [ ENC_SLOT_W-1:0] read_slot_q,
    input logic [ ENC_SLOT_W-1:0] raw_slot,
    input logic [  ENC_SLOTS-1:0] slot_full,
    input logic [FIELD_SLOTS-1:0] field_busy_q,
    input logic [FIELD_SLOTS-1:0] field_release,
    input logic                   choice_room,
    input logic                   rec_push,
    input logic                   rec_in_ready,
    input logic                   range_push,
    input logic                   range_in_ready
);

  // Sampling the reset in properties is intended, not a second reset domain
  /* verilator lint_off SYNCASYNCNET */

  a_read_full_slot :
  assert property (@(posedge clk) disable iff (!rst_n) scan_read |-> slot_full[read_slot_q])
  else $error("%m: residual pass on a slot that is not full");

  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(scan_read && raw_read && read_slot_q == raw_slot))
  else $error("%m: residual pass and raw write-back read one slot together");

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(read_slot_q) < ENC_SLOTS && (!raw_read || 32'(raw_slot) < ENC_SLOTS))
  else $error("%m: slot index out of range");

  a_field_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (field_release & ~field_busy_q) == '0)
  else $error("%m: a field slot is released that is not held");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(rec_push && !rec_in_ready) && !(range_push && !range_in_ready))
  else $error("%m: tile queue overflow");

  a_choice_room :
  assert property (@(posedge clk) disable iff (!rst_n) scan_start |-> choice_room)
  else $error("%m: tile started with the choice queue full");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_codec_enc wz_codec_enc_chk u_enc_chk (.*);
