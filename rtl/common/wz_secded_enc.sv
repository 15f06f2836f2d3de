// =============================================================================
// wz_secded_enc.sv : SECDED check bit encoder
// =============================================================================

module wz_secded_enc #(
    parameter int unsigned DATA_W = 64
) (
    input  logic [                        DATA_W-1:0] enc_data,
    output logic [wz_pkg::secded_check_w(DATA_W)-1:0] enc_check
);

  localparam int unsigned CheckW = wz_pkg::secded_check_w(DATA_W);

  if (DATA_W > wz_secded_pkg::secded_max_data_w(CheckW)) begin : g_width_error
    $error("wz_secded_enc: DATA_W %0d too wide for %0d check bits", DATA_W, CheckW);
  end

  logic [CheckW-1:0][DATA_W-1:0] check_rows;

  // Transpose the columns into one row per check bit
  for (genvar i = 0; i < DATA_W; i++) begin : g_column
    localparam logic [CheckW-1:0] Column = CheckW'(wz_secded_pkg::secded_column(CheckW, i));
    for (genvar j = 0; j < CheckW; j++) begin : g_row
      assign check_rows[j][i] = Column[j];
    end
  end

  for (genvar j = 0; j < CheckW; j++) begin : g_check
    assign enc_check[j] = ^(enc_data & check_rows[j]);
  end

endmodule
