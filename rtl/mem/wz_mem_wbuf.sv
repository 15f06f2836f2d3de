// =============================================================================
// wz_mem_wbuf.sv : Write-data buffer with SECDED before the AXI W channel
// =============================================================================

module wz_mem_wbuf
  import wz_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       wbuf_in_valid,
    output logic                       wbuf_in_ready,
    input  wz_axi_w_t                  wbuf_in_beat,
    input  logic      [  AXI_ID_W-1:0] wbuf_in_id,
    output logic      [AXI_DATA_W-1:0] m_axi_wdata,
    output logic      [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    output logic                       wbuf_ecc_corrected,
    output logic                       wbuf_error_valid,
    output logic      [  AXI_ID_W-1:0] wbuf_error_id,
    output logic                       wbuf_error_ctl,
    output logic                       wbuf_empty
);

  wz_axi_w_t       w_out;
  logic      [1:0] w_count;

  // Each 64-bit word is coded together with its eight strobes, and the ID and last flag
  // under a code of their own. The decode has its own stage between the buffer and the
  // AXI register, and a beat with a word that cannot be corrected leaves with every
  // strobe cleared.
  localparam int unsigned Words = AXI_DATA_W / 64;
  localparam int unsigned WordW = 64 + 8;
  localparam int unsigned WordChkW = secded_check_w(WordW);
  localparam int unsigned CtlW = AXI_ID_W + 1;
  localparam int unsigned CtlChkW = secded_check_w(CtlW);

  typedef struct packed {
    logic [Words-1:0][WordChkW-1:0] word_check;
    logic [CtlChkW-1:0]             ctl_check;
    logic [Words-1:0][WordW-1:0]    word;
    logic [CtlW-1:0]                ctl;
  } w_coded_t;

  typedef struct packed {
    wz_axi_w_t           beat;
    logic [AXI_ID_W-1:0] id;
    logic                failed;
  } w_plain_t;

  w_coded_t                        w_coded_in;
  w_coded_t                        w_coded_out;
  logic                            w_coded_valid;
  logic                            w_coded_pop;
  logic                            w_plain_ready;
  w_plain_t                        w_plain_in;
  /* verilator lint_off UNUSEDSIGNAL */  // the ID was taken at the decode
  w_plain_t                        w_plain_out;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the checker only
  logic                            w_out_failed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [Words-1:0]            w_word_single;
  logic     [Words-1:0]            w_word_double;
  logic                            w_ctl_single;
  logic                            w_ctl_double;
  logic     [Words-1:0][WordW-1:0] w_word_fixed;
  logic     [ CtlW-1:0]            w_ctl_fixed;
  logic     [      1:0]            w_coded_count;

  always_comb begin
    for (int word = 0; word < Words; word++) begin
      w_coded_in.word[word] = {wbuf_in_beat.strb[word*8+:8], wbuf_in_beat.data[word*64+:64]};
    end
    w_coded_in.ctl = {wbuf_in_id, wbuf_in_beat.last};
  end

  wz_secded_words_enc #(
      .WORDS (Words),
      .WORD_W(WordW)
  ) u_word_encode (
      .enc_data (w_coded_in.word),
      .enc_check(w_coded_in.word_check)
  );

  wz_secded_words_dec #(
      .WORDS (Words),
      .WORD_W(WordW)
  ) u_word_decode (
      .dec_data      (w_coded_out.word),
      .dec_check     (w_coded_out.word_check),
      .dec_data_fixed(w_word_fixed),
      .dec_single    (w_word_single),
      .dec_double    (w_word_double)
  );

  wz_secded_enc #(
      .DATA_W(CtlW)
  ) u_ctl_encode (
      .enc_data (w_coded_in.ctl),
      .enc_check(w_coded_in.ctl_check)
  );

  wz_secded_dec #(
      .DATA_W(CtlW)
  ) u_ctl_decode (
      .dec_data      (w_coded_out.ctl),
      .dec_check     (w_coded_out.ctl_check),
      .dec_data_fixed(w_ctl_fixed),
      .dec_single    (w_ctl_single),
      .dec_double    (w_ctl_double)
  );

  wz_fifo #(
      .WIDTH($bits(w_coded_t)),
      .DEPTH(2)
  ) u_w_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (wbuf_in_valid),
      .fifo_in_ready (wbuf_in_ready),
      .fifo_in_data  (w_coded_in),
      .fifo_out_valid(w_coded_valid),
      .fifo_out_ready(w_coded_pop),
      .fifo_out_data (w_coded_out),
      .fifo_count    (w_coded_count)
  );

  // Decode stage
  always_comb begin
    w_plain_in.failed = (|w_word_double) || w_ctl_double;
    for (int word = 0; word < Words; word++) begin
      w_plain_in.beat.data[word*64+:64] = w_word_fixed[word][63:0];
      w_plain_in.beat.strb[word*8+:8]   = w_plain_in.failed ? 8'h00 : w_word_fixed[word][71:64];
    end
    {w_plain_in.id, w_plain_in.beat.last} = w_ctl_fixed;
  end

  assign w_coded_pop = w_coded_valid && w_plain_ready;

  wz_fifo #(
      .WIDTH($bits(w_plain_t)),
      .DEPTH(2)
  ) u_w_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (w_coded_valid),
      .fifo_in_ready (w_plain_ready),
      .fifo_in_data  (w_plain_in),
      .fifo_out_valid(m_axi_wvalid),
      .fifo_out_ready(m_axi_wready),
      .fifo_out_data (w_plain_out),
      .fifo_count    (w_count)
  );

  assign w_out        = w_plain_out.beat;
  assign w_out_failed = w_plain_out.failed;

  assign m_axi_wdata  = w_out.data;
  assign m_axi_wstrb  = w_out.strb;
  assign m_axi_wlast  = w_out.last;

  // Corrected words are counted once per beat, and a failed beat fails its request. A
  // failed control field leaves the ID in doubt, so the record then names no tile.
  logic                ecc_single_q;
  logic                data_error_q1;
  logic [AXI_ID_W-1:0] data_error_id_q;
  logic                data_error_ctl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_single_q  <= 1'b0;
      data_error_q1 <= 1'b0;
    end else begin
      ecc_single_q  <= w_coded_pop && ((|w_word_single) || w_ctl_single) && !w_plain_in.failed;
      data_error_q1 <= w_coded_pop && w_plain_in.failed;
    end
  end

  always_ff @(posedge clk) begin
    if (w_coded_pop) begin
      data_error_id_q  <= w_plain_in.id;
      data_error_ctl_q <= w_ctl_double;
    end
  end

  assign wbuf_ecc_corrected = ecc_single_q;
  assign wbuf_error_valid   = data_error_q1;
  assign wbuf_error_id      = data_error_id_q;
  assign wbuf_error_ctl     = data_error_ctl_q;
  assign wbuf_empty         = (w_coded_count == '0) && (w_count == '0);

endmodule
