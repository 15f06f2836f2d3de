// =============================================================================
// wz_codec_buf.sv : SECDED-protected beat buffer for the codec
// =============================================================================

module wz_codec_buf
  import wz_pkg::*;
#(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = AXI_DATA_W
) (
    input  logic                     clk,
    input  logic                     buf_write,
    input  logic [$clog2(DEPTH)-1:0] buf_waddr,
    input  logic [        WIDTH-1:0] buf_wdata,
    input  logic                     buf_read,
    input  logic [$clog2(DEPTH)-1:0] buf_raddr,
    output logic [        WIDTH-1:0] buf_rdata,
    output logic                     buf_single,
    output logic                     buf_double
);

  localparam int unsigned WordW = 64;
  localparam int unsigned Words = WIDTH / WordW;
  localparam int unsigned CheckW = secded_check_w(WordW);
  localparam int unsigned CodeW = WordW + CheckW;

  logic [Words*CodeW-1:0] ram_wdata;
  logic [Words*CodeW-1:0] ram_rdata;
  logic [      Words-1:0] word_single;
  logic [      Words-1:0] word_double;

  // ===========================================================================
  // Check bits per 64-bit word
  // ===========================================================================

  for (genvar w = 0; w < Words; w++) begin : g_word
    logic [CheckW-1:0] check;

    wz_secded_enc #(
        .DATA_W(WordW)
    ) u_enc (
        .enc_data (buf_wdata[w*WordW+:WordW]),
        .enc_check(check)
    );

    assign ram_wdata[w*CodeW+:CodeW] = {check, buf_wdata[w*WordW+:WordW]};

    wz_secded_dec #(
        .DATA_W(WordW)
    ) u_dec (
        .dec_data      (ram_rdata[w*CodeW+:WordW]),
        .dec_check     (ram_rdata[w*CodeW+WordW+:CheckW]),
        .dec_data_fixed(buf_rdata[w*WordW+:WordW]),
        .dec_single    (word_single[w]),
        .dec_double    (word_double[w])
    );
  end

  assign buf_single = |word_single;
  assign buf_double = |word_double;

  // ===========================================================================
  // Storage
  // ===========================================================================

  wz_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(Words * CodeW)
  ) u_ram (
      .clk      (clk),
      .ram_write(buf_write),
      .ram_waddr(buf_waddr),
      .ram_wdata(ram_wdata),
      .ram_read (buf_read),
      .ram_raddr(buf_raddr),
      .ram_rdata(ram_rdata)
  );

endmodule
