// =============================================================================
// wz_secded_dec.sv : SECDED syndrome decoder and corrector
// =============================================================================

module wz_secded_dec #(
    parameter int unsigned DATA_W = 64
) (
    input  logic [                        DATA_W-1:0] dec_data,
    input  logic [wz_pkg::secded_check_w(DATA_W)-1:0] dec_check,
    output logic [                        DATA_W-1:0] dec_data_fixed,
    output logic                                      dec_single,
    output logic                                      dec_double
);

  localparam int unsigned CheckW = wz_pkg::secded_check_w(DATA_W);

  logic [CheckW-1:0] check_recomputed;
  logic [CheckW-1:0] syndrome;
  logic [DATA_W-1:0] data_flip;
  logic              check_bit_error;

  wz_secded_enc #(
      .DATA_W(DATA_W)
  ) u_recompute (
      .enc_data (dec_data),
      .enc_check(check_recomputed)
  );

  assign syndrome = check_recomputed ^ dec_check;

  // Syndrome match per data bit
  for (genvar i = 0; i < DATA_W; i++) begin : g_match
    localparam logic [CheckW-1:0] Column = CheckW'(wz_secded_pkg::secded_column(CheckW, i));
    assign data_flip[i] = (syndrome == Column);
  end

  // Weight-1 syndrome is an error in a check bit
  assign check_bit_error = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);

  assign dec_data_fixed = dec_data ^ data_flip;
  assign dec_single = (|data_flip) | check_bit_error;
  assign dec_double = (syndrome != '0) && !dec_single;

endmodule
