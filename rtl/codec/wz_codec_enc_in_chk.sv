// =============================================================================
// wz_codec_enc_in_chk.sv : Encoder slot bookkeeping assertions
// =============================================================================

module wz_codec_enc_in_chk
  import wz_pkg::*;
  import wz_codec_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_fire,
    input logic [   ENC_SLOT_W-1:0] fill_slot_q,
    input logic [    ENC_SLOTS-1:0] slot_busy_q,
    input logic [    ENC_SLOTS-1:0] slot_full_q,
    input logic [CODEC_BEATS_W-1:0] in_row_q,
    input logic                     half_q,
    /* verilator lint_off UNUSEDSIGNAL */  // only the pair flag is checked
    input wz_codec_lines_t          cache_codec_enc_lines
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Sampling the reset in properties is intended, not a second reset domain
  /* verilator lint_off SYNCASYNCNET */

  a_full_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_full_q & ~slot_busy_q) == '0)
  else $error("%m: a slot is full but not busy");

  a_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |-> !slot_busy_q[fill_slot_q])
  else $error("%m: transfer taken into a busy slot");

  a_tile_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |->
                   in_row_q < CODEC_BEATS_W'((10 * MAX_SAMPLES) / 4))
  else $error("%m: raw tile longer than the largest tile");

  a_pair_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire && cache_codec_enc_lines.pair |-> !half_q)
  else $error("%m: a line pair taken after a lone line of the same row");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_codec_enc_in wz_codec_enc_in_chk u_enc_in_chk (.*);
