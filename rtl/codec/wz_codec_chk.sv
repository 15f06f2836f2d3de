// =============================================================================
// wz_codec_chk.sv : Codec handshake and tile length assertions
// =============================================================================

module wz_codec_chk
  import wz_pkg::*;
  import wz_codec_pkg::*;
#(
    parameter int unsigned MSAA_MAX = MSAA_MAX_DEFAULT
) (
    input logic               clk,
    input logic               rst_n,
    input logic               cache_codec_enc_valid,
    input logic               cache_codec_enc_ready,
    input wz_codec_enc_tile_t cache_codec_enc_tile,
    input wz_codec_lines_t    cache_codec_enc_lines,
    input logic               codec_cache_enc_valid,
    input logic               codec_cache_enc_ready,
    input wz_codec_enc_info_t codec_cache_enc_info,
    input wz_codec_enc_beat_t codec_cache_enc_beat,
    input logic               cache_codec_dec_valid,
    input logic               cache_codec_dec_ready,
    input wz_codec_dec_tile_t cache_codec_dec_tile,
    input wz_codec_beat_t     cache_codec_dec_beat,
    input logic               codec_cache_dec_valid,
    input logic               codec_cache_dec_ready,
    input wz_codec_dec_lines_t codec_cache_dec_lines
);

  // Decoder tiles between input and output: four block records and one tile per read stage
  localparam int unsigned Pending = 16;

  logic                                          enc_in_fire;
  logic                                          enc_out_fire;
  logic                                          dec_in_fire;
  logic                                          dec_out_fire;
  logic [  CODEC_BEATS_W-1:0]                    enc_in_count_q;
  logic [  CODEC_BEATS_W-1:0]                    enc_in_beats;
  logic [  CODEC_BEATS_W-1:0]                    enc_out_count_q;
  logic [  CODEC_BEATS_W-1:0]                    dec_in_count_q;
  logic [  CODEC_BEATS_W-1:0]                    dec_out_count_q;
  logic [  CODEC_BEATS_W-1:0]                    dec_out_beats;
  logic [        Pending-1:0][CODEC_BEATS_W-1:0] dec_expect_q;
  logic [  $clog2(Pending):0]                    dec_expect_count_q;
  logic [  CODEC_BEATS_W-1:0]                    dec_expect_head;
  logic [$clog2(Pending)-1:0]                    dec_write_q;
  logic [$clog2(Pending)-1:0]                    dec_read_q;
  logic                                          dec_push;
  logic                                          dec_pop;

  assign enc_in_fire  = cache_codec_enc_valid && cache_codec_enc_ready;
  assign enc_in_beats = cache_codec_enc_lines.pair ? CODEC_BEATS_W'(2 * BEATS_PER_LINE) :
      CODEC_BEATS_W'(BEATS_PER_LINE);
  assign enc_out_fire = codec_cache_enc_valid && codec_cache_enc_ready;
  assign dec_in_fire  = cache_codec_dec_valid && cache_codec_dec_ready;
  assign dec_out_fire = codec_cache_dec_valid && codec_cache_dec_ready;
  assign dec_push     = dec_in_fire && dec_in_count_q == '0;
  assign dec_pop      = dec_out_fire && codec_cache_dec_lines.last;
  assign dec_out_beats = codec_cache_dec_lines.pair ? CODEC_BEATS_W'(2 * BEATS_PER_LINE) :
      CODEC_BEATS_W'(BEATS_PER_LINE);

  // ===========================================================================
  // Beat counts per tile, and the raw lengths the decoder owes
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_in_count_q     <= '0;
      enc_out_count_q    <= '0;
      dec_in_count_q     <= '0;
      dec_out_count_q    <= '0;
      dec_expect_count_q <= '0;
      dec_expect_q       <= '0;
      dec_write_q        <= '0;
      dec_read_q         <= '0;
    end else begin
      if (enc_in_fire) begin
        enc_in_count_q <= cache_codec_enc_lines.last ? '0 : enc_in_count_q + enc_in_beats;
      end
      if (enc_out_fire) begin
        enc_out_count_q <= codec_cache_enc_beat.last ? '0 : enc_out_count_q + 1'b1;
      end
      if (dec_in_fire) begin
        dec_in_count_q <= cache_codec_dec_beat.last ? '0 : dec_in_count_q + 1'b1;
      end
      if (dec_out_fire) begin
        dec_out_count_q <= codec_cache_dec_lines.last ? '0 : dec_out_count_q + dec_out_beats;
      end
      if (dec_push) begin
        dec_expect_q[dec_write_q] <= block_beats(
            cache_codec_dec_tile.format, cache_codec_dec_tile.samples_log2, TSTATE_RAW
        );
        dec_write_q <= dec_write_q + 1'b1;
      end
      if (dec_pop) begin
        dec_read_q <= dec_read_q + 1'b1;
      end
      dec_expect_count_q <= dec_expect_count_q + ($clog2(
          Pending
      ) + 1)'(dec_push) - ($clog2(
          Pending
      ) + 1)'(dec_pop);
    end
  end

  assign dec_expect_head = dec_expect_q[dec_read_q];

  // Sampling the reset in properties is intended, not a second reset domain
  /* verilator lint_off SYNCASYNCNET */

  // Checked from the second edge in reset, once the asynchronous reset has surely acted
  a_reset_quiet :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !cache_codec_enc_ready && !cache_codec_dec_ready &&
                   !codec_cache_enc_valid && !codec_cache_dec_valid)
  else $error("%m: codec port active in reset");

  // ===========================================================================
  // Streams hold their payload until taken
  // ===========================================================================

  a_enc_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cache_codec_enc_valid && !cache_codec_enc_ready |=>
                   cache_codec_enc_valid && $stable(
      cache_codec_enc_lines
  ) && $stable(
      cache_codec_enc_tile
  ))
  else $error("%m: encoder input changed while stalled");

  a_enc_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) codec_cache_enc_valid && !codec_cache_enc_ready |=>
                   codec_cache_enc_valid && $stable(
      codec_cache_enc_beat
  ) && $stable(
      codec_cache_enc_info
  ))
  else $error("%m: encoder output changed while stalled");

  a_dec_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cache_codec_dec_valid && !cache_codec_dec_ready |=>
                   cache_codec_dec_valid && $stable(
      cache_codec_dec_beat
  ) && $stable(
      cache_codec_dec_tile
  ))
  else $error("%m: decoder input changed while stalled");

  a_dec_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) codec_cache_dec_valid && !codec_cache_dec_ready |=>
                   codec_cache_dec_valid && $stable(
      codec_cache_dec_lines
  ))
  else $error("%m: decoder output changed while stalled");

  // ===========================================================================
  // Tile lengths
  // ===========================================================================

  // The encoder takes exactly the raw tile of a legal format within the sample ceiling
  a_enc_in_length :
  assert property (@(posedge clk) disable iff (!rst_n) enc_in_fire |->
                   cache_codec_enc_tile.format != FMT_RSVD &&
                   (4'd1 << cache_codec_enc_tile.samples_log2) <= 4'(MSAA_MAX) &&
                   cache_codec_enc_lines.last == (enc_in_count_q + enc_in_beats ==
                   block_beats(
      cache_codec_enc_tile.format, cache_codec_enc_tile.samples_log2, TSTATE_RAW
  )))
  else $error("%m: encoder input tile length wrong");

  a_enc_out_length :
  assert property (@(posedge clk) disable iff (!rst_n) enc_out_fire |->
                   codec_cache_enc_beat.last == (enc_out_count_q + 1'b1 == codec_cache_enc_info.beats))
  else $error("%m: encoder output length disagrees with its state");

  a_enc_info_stable :
  assert property (@(posedge clk) disable iff (!rst_n) enc_out_fire && !codec_cache_enc_beat.last |=>
                   $stable(
      codec_cache_enc_info
  ))
  else $error("%m: encoder state changed inside a tile");

  a_dec_out_length :
  assert property (@(posedge clk) disable iff (!rst_n) dec_out_fire |->
                   dec_expect_count_q != '0 && codec_cache_dec_lines.last == (dec_out_count_q + dec_out_beats == dec_expect_head))
  else $error("%m: decoder output length differs from the raw tile");

  a_dec_pending :
  assert property (@(posedge clk) disable iff (!rst_n) dec_expect_count_q <= ($clog2(
      Pending
  ) + 1)'(Pending))
  else $error("%m: more decoder tiles in flight than the checker tracks");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_codec wz_codec_chk #(.MSAA_MAX(MSAA_MAX)) u_codec_chk (.*);
