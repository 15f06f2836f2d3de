// =============================================================================
// wz_fifo_ram_ecc.sv : RAM FIFO with SECDED words and a coded key copy
// =============================================================================

// The body is coded per 64-bit word. The key is a copy of the fields that name
// the work, under a code of its own, so a word that cannot be corrected still
// leaves the key. Only the zero-syndrome test lies in the head path. A head that
// fails it is withheld for one cycle while its decoded copy is registered, and
// that copy is the head until the pop.
module wz_fifo_ram_ecc #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned KEY_W = 16,
    parameter int unsigned DEPTH = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       fifo_in_valid,
    output logic                       fifo_in_ready,
    input  logic [          WIDTH-1:0] fifo_in_data,
    input  logic [          KEY_W-1:0] fifo_in_key,
    output logic                       fifo_out_valid,
    input  logic                       fifo_out_ready,
    output logic [          WIDTH-1:0] fifo_out_data,
    output logic [          KEY_W-1:0] fifo_out_key,
    output logic                       fifo_out_fixed,
    output logic                       fifo_out_body_lost,
    output logic                       fifo_out_key_lost,
    output logic [$clog2(DEPTH+1)-1:0] fifo_count
);

  localparam int unsigned Words = (WIDTH + 63) / 64;
  localparam int unsigned BodyW = Words * 64;
  localparam int unsigned WordChkW = wz_pkg::secded_check_w(64);
  localparam int unsigned KeyChkW = wz_pkg::secded_check_w(KEY_W);

  typedef struct packed {
    logic [KeyChkW-1:0]             key_check;
    logic [KEY_W-1:0]               key;
    logic [Words-1:0][WordChkW-1:0] word_check;
    logic [Words-1:0][63:0]         word;
  } coded_t;

  // ===========================================================================
  // Encode and queue
  // ===========================================================================

  coded_t coded_in;
  coded_t coded_out;
  logic   coded_valid;
  logic   coded_pop;

  assign coded_in.word = BodyW'(fifo_in_data);
  assign coded_in.key  = fifo_in_key;

  wz_secded_words_enc #(
      .WORDS (Words),
      .WORD_W(64)
  ) u_encode (
      .enc_data (coded_in.word),
      .enc_check(coded_in.word_check)
  );

  wz_secded_enc #(
      .DATA_W(KEY_W)
  ) u_key_encode (
      .enc_data (coded_in.key),
      .enc_check(coded_in.key_check)
  );

  wz_fifo_ram #(
      .WIDTH($bits(coded_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (fifo_in_valid),
      .fifo_in_ready (fifo_in_ready),
      .fifo_in_data  (coded_in),
      .fifo_out_valid(coded_valid),
      .fifo_out_ready(coded_pop),
      .fifo_out_data (coded_out),
      .fifo_count    (fifo_count)
  );

  // ===========================================================================
  // Head check
  // ===========================================================================

  logic [Words-1:0][63:0] word_fixed;
  logic [Words-1:0]       word_single;
  logic [Words-1:0]       word_double;
  logic [KEY_W-1:0]       key_fixed;
  logic                   key_single;
  logic                   key_double;
  logic                   head_clean;
  logic                   fix_load;
  logic                   fix_valid_q;
  logic [WIDTH-1:0]       fix_body_q;
  logic [KEY_W-1:0]       fix_key_q;
  logic                   fix_fixed_q;
  logic                   fix_body_lost_q;
  logic                   fix_key_lost_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the last word is padded with zeros
  logic [BodyW-1:0]       raw_body;
  logic [BodyW-1:0]       fixed_body;
  /* verilator lint_on UNUSEDSIGNAL */

  wz_secded_words_dec #(
      .WORDS (Words),
      .WORD_W(64)
  ) u_decode (
      .dec_data      (coded_out.word),
      .dec_check     (coded_out.word_check),
      .dec_data_fixed(word_fixed),
      .dec_single    (word_single),
      .dec_double    (word_double)
  );

  wz_secded_dec #(
      .DATA_W(KEY_W)
  ) u_key_decode (
      .dec_data      (coded_out.key),
      .dec_check     (coded_out.key_check),
      .dec_data_fixed(key_fixed),
      .dec_single    (key_single),
      .dec_double    (key_double)
  );

  assign raw_body   = coded_out.word;
  assign fixed_body = word_fixed;
  assign head_clean = (word_single == '0) && (word_double == '0) && !key_single && !key_double;
  assign fix_load   = coded_valid && !fix_valid_q && !head_clean;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid_q <= 1'b0;
    end else if (coded_pop) begin
      fix_valid_q <= 1'b0;
    end else if (fix_load) begin
      fix_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fix_load) begin
      fix_body_q      <= fixed_body[WIDTH-1:0];
      fix_key_q       <= key_fixed;
      fix_fixed_q     <= ((word_single & ~word_double) != '0) || (key_single && !key_double);
      fix_body_lost_q <= (word_double != '0);
      fix_key_lost_q  <= key_double;
    end
  end

  assign coded_pop          = fifo_out_ready && fifo_out_valid;
  assign fifo_out_valid     = coded_valid && (head_clean || fix_valid_q);
  assign fifo_out_data      = fix_valid_q ? fix_body_q : raw_body[WIDTH-1:0];
  assign fifo_out_key       = fix_valid_q ? fix_key_q : coded_out.key;
  assign fifo_out_fixed     = fix_valid_q && fix_fixed_q;
  assign fifo_out_body_lost = fix_valid_q && fix_body_lost_q;
  assign fifo_out_key_lost  = fix_valid_q && fix_key_lost_q;

`ifndef SYNTHESIS

  // Testbench access by hierarchical call: bit k of the body mask flips body bit k, and bit
  // k of the key mask flips key bit k, in the head word
  function automatic void inject_error(input logic [BodyW-1:0] body_mask, input logic [KEY_W-1:0] key_mask);
    coded_t mask;
    mask      = '0;
    mask.word = body_mask;
    mask.key  = key_mask;
    u_fifo.inject_error(mask);
  endfunction

`endif

endmodule
