// =============================================================================
// wz_codec_dec_chk.sv : Decoder block record and pass-through assertions
// =============================================================================

module wz_codec_dec_chk #(
    parameter int unsigned BLOCKS     = 4,
    parameter int unsigned BUF_ADDR_W = 5
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      buf_read,
    input logic                      read_ok,
    input logic                      read_last,
    input logic [$clog2(BLOCKS)-1:0] read_block_q,
    input logic [        BLOCKS-1:0] block_valid_q,
    input logic [        BLOCKS-1:0] block_full_q,
    input logic [      BUF_ADDR_W:0] rows_used_q,
    input logic                      pass_take
);

  // Sampling the reset in properties is intended, not a second reset domain
  /* verilator lint_off SYNCASYNCNET */

  a_full_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (block_full_q & ~block_valid_q) == '0)
  else $error("%m: a block record is full but not taken");

  a_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n) buf_read |-> read_ok && block_valid_q[read_block_q])
  else $error("%m: block read before its rows and header are in");

  a_last_read_full :
  assert property (@(posedge clk) disable iff (!rst_n) buf_read && read_last |-> block_full_q[read_block_q])
  else $error("%m: last transfer read before the whole block was in");

  a_rows_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rows_used_q <= (BUF_ADDR_W + 1)'(1 << BUF_ADDR_W))
  else $error("%m: more block rows taken than the buffer holds");

  // A raw fill passes only with no earlier block held, which keeps tiles in order
  a_pass_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pass_take |-> block_valid_q == '0)
  else $error("%m: raw fill passed a held block");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_codec_dec wz_codec_dec_chk #(
    .BLOCKS    (Blocks),
    .BUF_ADDR_W(BufAddrW)
) u_dec_chk (.*);
