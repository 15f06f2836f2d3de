// =============================================================================
// wz_secded_words_enc.sv : SECDED check bits per word of a wide bus
// =============================================================================

module wz_secded_words_enc #(
    parameter int unsigned WORDS  = 8,
    parameter int unsigned WORD_W = 64
) (
    input  logic [                        WORDS*WORD_W-1:0] enc_data,
    output logic [WORDS*wz_pkg::secded_check_w(WORD_W)-1:0] enc_check
);

  localparam int unsigned CheckW = wz_pkg::secded_check_w(WORD_W);

  for (genvar w = 0; w < WORDS; w++) begin : g_word
    wz_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .enc_data (enc_data[w*WORD_W+:WORD_W]),
        .enc_check(enc_check[w*CheckW+:CheckW])
    );
  end

endmodule
