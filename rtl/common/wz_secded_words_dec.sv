// =============================================================================
// wz_secded_words_dec.sv : SECDED correction per word of a wide bus
// =============================================================================

module wz_secded_words_dec #(
    parameter int unsigned WORDS  = 8,
    parameter int unsigned WORD_W = 64
) (
    input  logic [                        WORDS*WORD_W-1:0] dec_data,
    input  logic [WORDS*wz_pkg::secded_check_w(WORD_W)-1:0] dec_check,
    output logic [                        WORDS*WORD_W-1:0] dec_data_fixed,
    output logic [                               WORDS-1:0] dec_single,
    output logic [                               WORDS-1:0] dec_double
);

  localparam int unsigned CheckW = wz_pkg::secded_check_w(WORD_W);

  for (genvar w = 0; w < WORDS; w++) begin : g_word
    wz_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .dec_data      (dec_data[w*WORD_W+:WORD_W]),
        .dec_check     (dec_check[w*CheckW+:CheckW]),
        .dec_data_fixed(dec_data_fixed[w*WORD_W+:WORD_W]),
        .dec_single    (dec_single[w]),
        .dec_double    (dec_double[w])
    );
  end

endmodule
