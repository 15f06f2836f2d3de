// =============================================================================
// wz_codec.sv : Lossless tile codec unit
// =============================================================================

module wz_codec
  import wz_pkg::*;
#(
    parameter int unsigned MSAA_MAX = MSAA_MAX_DEFAULT
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      cache_codec_enc_valid,
    output logic                      cache_codec_enc_ready,
    input  wz_codec_enc_tile_t        cache_codec_enc_tile,
    input  wz_codec_lines_t           cache_codec_enc_lines,
    output logic                      codec_cache_enc_valid,
    input  logic                      codec_cache_enc_ready,
    output wz_codec_enc_info_t        codec_cache_enc_info,
    output wz_codec_enc_beat_t        codec_cache_enc_beat,
    input  logic                      cache_codec_dec_valid,
    output logic                      cache_codec_dec_ready,
    input  wz_codec_dec_tile_t        cache_codec_dec_tile,
    input  wz_codec_beat_t            cache_codec_dec_beat,
    output logic                      codec_cache_dec_valid,
    input  logic                      codec_cache_dec_ready,
    output wz_codec_dec_lines_t       codec_cache_dec_lines,
    output logic                [1:0] codec_cache_corrected,
    output logic                      codec_cache_enc_idle,
    output logic                      codec_cache_dec_idle
);

  logic [1:0] enc_corrected;
  logic dec_corrected;
  logic enc_idle;
  logic dec_idle;

  wz_codec_enc #(
      .MSAA_MAX(MSAA_MAX)
  ) u_enc (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cache_codec_enc_valid    (cache_codec_enc_valid),
      .cache_codec_enc_ready    (cache_codec_enc_ready),
      .cache_codec_enc_tile     (cache_codec_enc_tile),
      .cache_codec_enc_lines    (cache_codec_enc_lines),
      .codec_cache_enc_valid    (codec_cache_enc_valid),
      .codec_cache_enc_ready    (codec_cache_enc_ready),
      .codec_cache_enc_info     (codec_cache_enc_info),
      .codec_cache_enc_beat     (codec_cache_enc_beat),
      .codec_cache_enc_corrected(enc_corrected),
      .codec_enc_idle           (enc_idle)
  );

  wz_codec_dec #(
      .MSAA_MAX(MSAA_MAX)
  ) u_dec (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cache_codec_dec_valid    (cache_codec_dec_valid),
      .cache_codec_dec_ready    (cache_codec_dec_ready),
      .cache_codec_dec_tile     (cache_codec_dec_tile),
      .cache_codec_dec_beat     (cache_codec_dec_beat),
      .codec_cache_dec_valid    (codec_cache_dec_valid),
      .codec_cache_dec_ready    (codec_cache_dec_ready),
      .codec_cache_dec_lines    (codec_cache_dec_lines),
      .codec_cache_dec_corrected(dec_corrected),
      .codec_dec_idle           (dec_idle)
  );

  // Up to three buffers can correct in one cycle
  assign codec_cache_corrected = enc_corrected + 2'(dec_corrected);
  assign codec_cache_enc_idle  = enc_idle;
  assign codec_cache_dec_idle  = dec_idle;

endmodule
